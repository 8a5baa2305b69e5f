// Rename and commit clusters under free front-end and execution inputs

module ysmt_core_formal
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          [NumThreads-1:0]            fe_valid_i,
    input count_t        [NumThreads-1:0]            fe_count_i,
    input fe_uop_t       [NumThreads-1:0][Width-1:0] fe_group_i,
    input cpl_t          [NumCplPorts-1:0]           cpl_i,
    input logic          [NumThreads-1:0]            irq_i,
    input thread_ctrl_t  [NumThreads-1:0]            thread_ctrl_i,
    input rename_age_t                               rename_age_i
);

  localparam int unsigned RowSeqW = SeqW - RobBankW;

  // Groups and completions as the clusters see them
  fe_uop_t [NumThreads-1:0][Width-1:0] fe_group;
  cpl_t [NumCplPorts-1:0] cpl;

  // Rename to commit
  count_t [NumThreads-1:0] fe_accept;
  dispatch_t dispatch;
  rob_alloc_t rob_alloc;
  logic [NumThreads-1:0][RobCountW-1:0] rob_count;
  logic [RobRowW:0] rob_free_rows;
  logic [NumThreads-1:0][RobBankW-1:0] rob_tail_room;
  thread_mask_t thread_block;
  logic [NumThreads-1:0][PregW:0] int_regs;
  logic [NumThreads-1:0][PregW:0] fp_regs;

  // Recovery to rename
  preg_release_t [Width-1:0] commit_release;
  walk_t walk;
  restore_t restore;
  cp_release_t cp_release;
  sq_rewind_t [NumThreads-1:0] sq_rewind;
  flush_t [NumThreads-1:0] flush;
  redirect_t [NumThreads-1:0] redirect;
  thread_state_e [NumThreads-1:0] thread_state;
  logic [NumThreads-1:0] miss_throttled;
  retire_t [NumRetireSlots-1:0] retire;
  rf_read_t [NumRetireSlots-1:0] rf_read;

  // Scheduler stand-in: empty queues, no wakeups and no load status
  logic [NumQueues-1:0][QueueCountW-1:0] queue_free;
  thread_shares_t [NumThreads-1:0] shares;

  assign queue_free[QueueIq0] = QueueCountW'(Iq0Entries);
  assign queue_free[QueueIq1] = QueueCountW'(Iq1Entries);
  assign queue_free[QueueMq]  = QueueCountW'(MqEntries);
  assign queue_free[QueueFq]  = QueueCountW'(FqEntries);

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int resource = 0; resource < NumResources; resource++) begin
        shares[thread][resource] = share_reset(resource_e'(resource));
      end
    end
  end

  ysmt_rename_dispatch u_rename_dispatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fe_valid_i      (fe_valid_i),
      .fe_count_i      (fe_count_i),
      .fe_group_i      (fe_group),
      .fe_accept_o     (fe_accept),
      .thread_block_i  (thread_block),
      .rob_count_i     (rob_count),
      .rob_free_rows_i (rob_free_rows),
      .rob_tail_room_i (rob_tail_room),
      .rob_alloc_i     (rob_alloc),
      .queue_free_i    (queue_free),
      .queue_count_i   ('0),
      .alu_port_load_i ('0),
      .wakeup_i        ('0),
      .mode_static_i   (1'b0),
      .rename_age_i    (rename_age_i),
      .shares_i        (shares),
      .thread_state_i  (thread_state),
      .miss_throttled_i(miss_throttled),
      .replay_apply_i  ('0),
      .flush_i         (flush),
      .commit_release_i(commit_release),
      .walk_i          (walk),
      .restore_i       (restore),
      .cp_release_i    (cp_release),
      .sq_rewind_i     (sq_rewind),
      .sq_release_i    ('0),
      .dispatch_o      (dispatch),
      .int_regs_o      (int_regs),
      .fp_regs_o       (fp_regs)
  );

  ysmt_commit_recovery u_commit_recovery (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_i      (dispatch),
      .rob_alloc_o     (rob_alloc),
      .rob_count_o     (rob_count),
      .rob_free_rows_o (rob_free_rows),
      .rob_tail_room_o (rob_tail_room),
      .thread_block_o  (thread_block),
      .cpl_i           (cpl),
      .replay_apply_i  ('0),
      .mode_static_i   (1'b0),
      .miss_throttled_o(miss_throttled),
      .irq_i           (irq_i),
      .trap_vector_i   ('0),
      .thread_ctrl_i   (thread_ctrl_i),
      .thread_state_o  (thread_state),
      .flush_o         (flush),
      .redirect_o      (redirect),
      .commit_release_o(commit_release),
      .walk_o          (walk),
      .restore_o       (restore),
      .cp_release_o    (cp_release),
      .sq_rewind_o     (sq_rewind),
      .retire_o        (retire),
      .rf_read_o       (rf_read),
      .rf_read_data_i  ('0)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Narrow the groups and completions for the partition proof
  // With YSMT_NARROW_FRONT the groups read no sources, write only x0 to x3 and f0 to f3 and
  // carry zero pc, instruction, predicted pc and cause, and a completion takes its thread and
  // sequence number from the entry it names. Tied off here, the cut bits leave the netlist
  // instead of reaching the solver as free inputs held by assumptions.
  always_comb begin
    fe_group = fe_group_i;
    cpl = cpl_i;
`ifdef YSMT_NARROW_FRONT
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int slot = 0; slot < Width; slot++) begin
        fe_group[thread][slot].pc = '0;
        fe_group[thread][slot].insn = '0;
        fe_group[thread][slot].pred_npc = '0;
        fe_group[thread][slot].cause = '0;
        fe_group[thread][slot].src1_class = RegNone;
        fe_group[thread][slot].src1 = '0;
        fe_group[thread][slot].src2_class = RegNone;
        fe_group[thread][slot].src2 = '0;
        fe_group[thread][slot].dst = areg_t'(fe_group_i[thread][slot].dst[1:0]);
      end
    end
    for (int port = 0; port < NumCplPorts; port++) begin
      rob_row_t row;
      row = cpl_i[port].rob_idx[RobIdxW-1:RobBankW];
      cpl[port].thread = u_commit_recovery.u_rob.owner_thread_q[row];
      cpl[port].seq = {u_commit_recovery.u_rob.owner_row_seq_q[row],
                       cpl_i[port].rob_idx[RobBankW-1:0]};
      cpl[port].target = '0;
      cpl[port].cause = '0;
      cpl[port].dst_class = RegNone;
      cpl[port].dst = '0;
    end
`endif
  end

  // Present well-formed groups, without the fields that only travel
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      assume (!fe_valid_i[thread] || (fe_count_i[thread] != '0 && fe_count_i[thread] <= Width));
      for (int slot = 0; slot < Width; slot++) begin
        assume (fe_group[thread][slot].pc == '0);
        assume (fe_group[thread][slot].insn == '0);
        assume (fe_group[thread][slot].pred_npc == '0);
        assume (fe_group[thread][slot].cause == '0);
        assume (fe_group[thread][slot].src1_class != reg_class_e'(2'd3));
        assume (fe_group[thread][slot].src2_class != reg_class_e'(2'd3));
        assume (fe_group[thread][slot].dst_class != reg_class_e'(2'd3));
        assume (fe_group[thread][slot].branch == (fe_group[thread][slot].uop_class == UopBranch));
        assume (!fe_group[thread][slot].wfi || fe_group[thread][slot].serialize);
      end
    end
  end

  // Complete live, uncompleted entries once, on the port rules of the interface
  always_comb begin
    for (int port = 0; port < NumCplPorts; port++) begin
      rob_idx_t index;
      rob_row_t row;
      logic [RowSeqW-1:0] row_seq;
      thread_t thread;
      index = cpl[port].rob_idx;
      row = index[RobIdxW-1:RobBankW];
      thread = cpl[port].thread;
      row_seq = u_commit_recovery.u_rob.owner_row_seq_q[row];
      if (cpl[port].valid) begin
        assume (32'(thread) < NumThreads);
        assume (u_commit_recovery.u_rob.owner_valid_q[row]);
        assume (u_commit_recovery.u_rob.owner_thread_q[row] == thread);
        assume (cpl[port].seq == {row_seq, index[RobBankW-1:0]});
        assume (seq_t'(cpl[port].seq - u_commit_recovery.u_rob.head_q[thread]) <
                seq_t'(u_commit_recovery.u_rob.tail_q[thread] - u_commit_recovery.u_rob.head_q[thread]));
        assume (!u_commit_recovery.u_rob.complete_q[index]);
        assume (!cpl[port].mispredict || (port == int'(PortAluBr) &&
                                            u_commit_recovery.u_rob.branch_q[index]));
        assume (!cpl[port].refetch || port == int'(PortLoad) || port == int'(PortStore));
        assume (cpl[port].target == '0);
        assume (cpl[port].cause == '0);
        for (int other = port + 1; other < NumCplPorts; other++) begin
          assume (!cpl[other].valid || cpl[other].rob_idx != index);
        end
      end
    end
  end

  // Check the properties of the chosen proof
`ifdef YSMT_PROVE_RETIRE
  // Reach two retire groups of every thread
  logic [NumThreads-1:0][1:0] retire_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_groups_q <= '0;
    end else if (retire[0].valid && retire_groups_q[retire[0].thread] != 2'd2) begin
      retire_groups_q[retire[0].thread] <= retire_groups_q[retire[0].thread] + 2'd1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        cover (retire_groups_q[thread] == 2'd2);
      end
    end
  end

  ysmt_props_retire u_props_retire (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .retire_i  (retire),
      .read_seq_i(u_commit_recovery.u_retire.read_seq_q)
  );
`endif

`ifdef YSMT_PROVE_REGS
  // Reach every event that moves a register
  logic release_any;
  logic kill_any;

  always_comb begin
    release_any = 1'b0;
    kill_any = 1'b0;
    for (int slot = 0; slot < Width; slot++) begin
      release_any = release_any || commit_release[slot].valid;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      kill_any = kill_any || (redirect[thread].valid && redirect[thread].kind == RedirectStop);
    end
  end

  // Cover the walk-back step in a task of its own. Checked after the other three covers
  // in one run, it stayed open for minutes, where alone it is found within a minute.
  always_comb begin
    if (rst_ni) begin
`ifdef YSMT_REACH_WALK
      cover (walk.valid);
`else
      cover (release_any);
      cover (restore.valid);
      cover (kill_any);
`endif
    end
  end

`define YSMT_FORMAL_REGS(NAME, CLASS, NUM, FREE, MAP)                         \
  ysmt_props_regs #(                                                          \
      .RegClass   (CLASS),                                                    \
      .NumPregs   (NUM),                                                      \
      .CheckedRows(`YSMT_FORMAL_ROWS)                                         \
  ) NAME (                                                                    \
      .clk_i           (clk_i),                                               \
      .rst_ni          (rst_ni),                                              \
      .free_i          (u_rename_dispatch.FREE),                              \
      .map_i           (u_rename_dispatch.MAP),                               \
      .restore_valid_i (u_rename_dispatch.map_restore_valid),                 \
      .restore_thread_i(u_rename_dispatch.map_restore_thread),                \
      .restore_map_i   (u_rename_dispatch.map_restore),                       \
      .r2_valid_i      (u_rename_dispatch.u_rename.r2_valid_q),               \
      .r2_slot_valid_i (u_rename_dispatch.u_rename.r2_slot_valid_q),          \
      .r2_class_i      ({u_rename_dispatch.u_rename.r2_slot_q[3].dst_class,   \
                         u_rename_dispatch.u_rename.r2_slot_q[2].dst_class,   \
                         u_rename_dispatch.u_rename.r2_slot_q[1].dst_class,   \
                         u_rename_dispatch.u_rename.r2_slot_q[0].dst_class}), \
      .r2_dst_i        ({u_rename_dispatch.u_rename.r2_slot_q[3].dst,         \
                         u_rename_dispatch.u_rename.r2_slot_q[2].dst,         \
                         u_rename_dispatch.u_rename.r2_slot_q[1].dst,         \
                         u_rename_dispatch.u_rename.r2_slot_q[0].dst}),       \
      .owner_valid_i   (u_commit_recovery.u_rob.owner_valid_q),               \
      .owner_thread_i  (u_commit_recovery.u_rob.owner_thread_q),              \
      .owner_row_seq_i (u_commit_recovery.u_rob.owner_row_seq_q),             \
      .dst_class_i     (u_commit_recovery.u_rob.dst_class_q),                 \
      .dst_old_i       (u_commit_recovery.u_rob.dst_old_q),                   \
      .head_i          (u_commit_recovery.u_rob.head_q),                      \
      .tail_i          (u_commit_recovery.u_rob.tail_q),                      \
      .walk_pending_i  (u_commit_recovery.u_recovery.walk_pending_q),         \
      .walk_ptr_i      (u_commit_recovery.u_recovery.walk_ptr_q),             \
      .commit_release_i(commit_release),                                      \
      .walk_i          (walk)                                                 \
  );

  `YSMT_FORMAL_REGS(u_props_int_regs, RegInt, NumIntPregs, int_free, int_map)
  `YSMT_FORMAL_REGS(u_props_fp_regs, RegFp, NumFpPregs, fp_free, fp_map)
`endif

endmodule
