// Rename and dispatch cluster

`include "ysmt_assert.svh"

module ysmt_rename_dispatch
  import ysmt_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Front-end channels
    input  logic    [NumThreads-1:0]            fe_valid_i,
    input  count_t  [NumThreads-1:0]            fe_count_i,
    input  fe_uop_t [NumThreads-1:0][Width-1:0] fe_group_i,
    output count_t  [NumThreads-1:0]            fe_accept_o,

    // Reorder buffer
    input thread_mask_t                                 thread_block_i,
    input logic         [NumThreads-1:0][RobCountW-1:0] rob_count_i,
    input logic         [     RobRowW:0]                rob_free_rows_i,
    input logic         [NumThreads-1:0][ RobBankW-1:0] rob_tail_room_i,
    input rob_alloc_t                                   rob_alloc_i,

    // Issue queues and wakeup
    input logic          [     NumQueues-1:0][QueueCountW-1:0]                  queue_free_i,
    input logic          [    NumThreads-1:0][  NumQueues-1:0][QueueCountW-1:0] queue_count_i,
    input logic          [               2:0][QueueCountW-1:0]                  alu_port_load_i,
    input wakeup_t       [NumWakeupBuses-1:0]                                   wakeup_i,
    input replay_apply_t                                                        replay_apply_i,

    // Shares, mode and throttles
    input logic                            mode_static_i,
    input thread_shares_t [NumThreads-1:0] shares_i,
    input thread_state_e  [NumThreads-1:0] thread_state_i,
    input logic           [NumThreads-1:0] miss_throttled_i,
    input rename_age_t                     rename_age_i,

    // Recovery and commit
    input flush_t        [NumThreads-1:0] flush_i,
    input preg_release_t [     Width-1:0] commit_release_i,
    input walk_t                          walk_i,
    input restore_t                       restore_i,
    input cp_release_t                    cp_release_i,
    input sq_rewind_t    [NumThreads-1:0] sq_rewind_i,
    input logic          [NumThreads-1:0] sq_release_i,

    // Dispatched group and register occupancy
    output dispatch_t                           dispatch_o,
    output logic      [NumThreads-1:0][PregW:0] int_regs_o,
    output logic      [NumThreads-1:0][PregW:0] fp_regs_o
);

  localparam int unsigned NumSources = 2 * Width;
  localparam int unsigned NumReleases = 3 * Width;
  localparam int unsigned SnapshotW = (2 * NumArchRegs - 1) * PregW;

  // R1 group
  logic r1_valid;
  thread_t r1_thread;
  count_t r1_count;
  fe_uop_t [Width-1:0] r1_uop;
  port_e [Width-1:0] r1_port;
  logic [Width-1:0] r1_int_dst;
  logic [Width-1:0] r1_fp_dst;
  count_t r1_int_alloc;
  count_t r1_fp_alloc;
  count_t r1_store;
  count_t [NumQueues-1:0] r1_queue;
  sq_idx_t [NumThreads-1:0] sq_tail;

  // Allowances and room
  count_t [NumThreads-1:0] rob_allow;
  count_t [NumThreads-1:0] int_allow;
  count_t [NumThreads-1:0] fp_allow;
  count_t [NumThreads-1:0] store_allow;
  count_t [NumThreads-1:0][NumQueues-1:0] queue_allow;
  logic [NumThreads-1:0] rob_room;
  logic [NumThreads-1:0] int_room;
  logic [NumThreads-1:0] fp_room;
  logic [NumThreads-1:0] store_room;
  logic [NumThreads-1:0][NumQueues-1:0] queue_room;

  // Free lists
  preg_t [Width-1:0] int_cand;
  preg_t [Width-1:0] fp_cand;
  count_t int_cand_count;
  count_t fp_cand_count;
  count_t int_cand_next;
  count_t fp_cand_next;
  logic int_cand_any;
  logic fp_cand_any;
  logic [NumIntPregs-1:0] int_free;
  logic [NumFpPregs-1:0] fp_free;
  preg_release_t [NumReleases-1:0] release_list;

  // Maps and busy tables
  preg_t [NumThreads-1:0][NumArchRegs-1:0] int_map;
  preg_t [NumThreads-1:0][NumArchRegs-1:0] fp_map;
  preg_t [NumSources-1:0] src_preg;
  logic [NumSources-1:0] int_ready;
  logic [NumSources-1:0] fp_ready;
  poison_t [NumSources-1:0] int_poison;
  poison_t [NumSources-1:0] fp_poison;

  // Dispatch writes
  logic [Width-1:0] map_write;
  logic [Width-1:0] int_busy;
  logic [Width-1:0] fp_busy;
  logic [Width-1:0] int_mask_slot;
  logic [Width-1:0] fp_mask_slot;
  logic [Width-1:0] mask_after;
  logic [NumCheckpoints-1:0] mask_thread;
  logic [NumCheckpoints-1:0] mask_new;
  preg_release_t [Width-1:0] squash_release;
  reg_class_e [Width-1:0] disp_class;
  areg_t [Width-1:0] disp_arch;
  preg_t [Width-1:0] disp_preg;

  // Checkpoints
  logic cp_free_valid;
  cp_id_t cp_free_id;
  thread_mask_t cp_thread_full;
  logic [NumCheckpoints-1:0] cp_active;
  thread_t [NumCheckpoints-1:0] cp_owner;
  logic [NumCheckpoints-1:0] cp_clear;
  logic cp_alloc;
  seq_t cp_alloc_seq;
  logic [SnapshotW-1:0] cp_alloc_map;
  logic map_restore_valid;
  thread_t map_restore_thread;
  logic [SnapshotW-1:0] map_restore;

  // ROB minimum in force, for the age guard
  share_count_t [NumThreads-1:0] rob_minimum;

  // Thread choice and admission
  ysmt_dispatch u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fe_valid_i     (fe_valid_i),
      .fe_count_i     (fe_count_i),
      .fe_group_i     (fe_group_i),
      .fe_accept_o    (fe_accept_o),
      .thread_block_i (thread_block_i),
      .rob_count_i    (rob_count_i),
      .alu_port_load_i(alu_port_load_i),
      .flush_i        (flush_i),
      .mode_static_i  (mode_static_i),
      .rob_minimum_i  (rob_minimum),
      .rename_age_i   (rename_age_i),
      .rob_allow_i    (rob_allow),
      .int_allow_i    (int_allow),
      .fp_allow_i     (fp_allow),
      .store_allow_i  (store_allow),
      .queue_allow_i  (queue_allow),
      .rob_room_i     (rob_room),
      .int_room_i     (int_room),
      .fp_room_i      (fp_room),
      .store_room_i   (store_room),
      .queue_room_i   (queue_room),
      .r1_valid_o     (r1_valid),
      .r1_thread_o    (r1_thread),
      .r1_count_o     (r1_count),
      .r1_uop_o       (r1_uop),
      .r1_port_o      (r1_port),
      .r1_int_dst_o   (r1_int_dst),
      .r1_fp_dst_o    (r1_fp_dst),
      .r1_int_alloc_o (r1_int_alloc),
      .r1_fp_alloc_o  (r1_fp_alloc),
      .r1_store_o     (r1_store),
      .r1_queue_o     (r1_queue)
  );

  // Allowances, shares and store credits
  ysmt_partition u_partition (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mode_static_i   (mode_static_i),
      .shares_i        (shares_i),
      .thread_state_i  (thread_state_i),
      .miss_throttled_i(miss_throttled_i),
      .rob_count_i     (rob_count_i),
      .rob_free_rows_i (rob_free_rows_i),
      .rob_tail_room_i (rob_tail_room_i),
      .queue_free_i    (queue_free_i),
      .queue_count_i   (queue_count_i),
      .int_regs_i      (int_regs_o),
      .fp_regs_i       (fp_regs_o),
      .int_free_next_i (int_cand_next),
      .fp_free_next_i  (fp_cand_next),
      .int_free_any_i  (int_cand_any),
      .fp_free_any_i   (fp_cand_any),
      .flush_i         (flush_i),
      .sq_rewind_i     (sq_rewind_i),
      .sq_release_i    (sq_release_i),
      .r1_valid_i      (r1_valid),
      .r1_thread_i     (r1_thread),
      .r1_count_i      (r1_count),
      .r1_int_i        (r1_int_alloc),
      .r1_fp_i         (r1_fp_alloc),
      .r1_store_i      (r1_store),
      .r1_queue_i      (r1_queue),
      .rob_allow_o     (rob_allow),
      .int_allow_o     (int_allow),
      .fp_allow_o      (fp_allow),
      .store_allow_o   (store_allow),
      .queue_allow_o   (queue_allow),
      .rob_room_o      (rob_room),
      .int_room_o      (int_room),
      .fp_room_o       (fp_room),
      .store_room_o    (store_room),
      .queue_room_o    (queue_room),
      .sq_tail_o       (sq_tail),
      .rob_minimum_o   (rob_minimum)
  );

  // Rename stages
  ysmt_rename u_rename (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .r1_valid_i      (r1_valid),
      .r1_thread_i     (r1_thread),
      .r1_count_i      (r1_count),
      .r1_uop_i        (r1_uop),
      .r1_port_i       (r1_port),
      .r1_int_dst_i    (r1_int_dst),
      .r1_fp_dst_i     (r1_fp_dst),
      .int_cand_i      (int_cand),
      .fp_cand_i       (fp_cand),
      .int_map_i       (int_map),
      .fp_map_i        (fp_map),
      .src_preg_o      (src_preg),
      .int_ready_i     (int_ready),
      .fp_ready_i      (fp_ready),
      .int_poison_i    (int_poison),
      .fp_poison_i     (fp_poison),
      .cp_free_valid_i (cp_free_valid),
      .cp_free_id_i    (cp_free_id),
      .cp_thread_full_i(cp_thread_full),
      .cp_active_i     (cp_active),
      .cp_owner_i      (cp_owner),
      .sq_tail_i       (sq_tail),
      .rob_alloc_i     (rob_alloc_i),
      .flush_i         (flush_i),
      .dispatch_o      (dispatch_o),
      .map_write_o     (map_write),
      .int_busy_o      (int_busy),
      .fp_busy_o       (fp_busy),
      .int_mask_slot_o (int_mask_slot),
      .fp_mask_slot_o  (fp_mask_slot),
      .mask_after_o    (mask_after),
      .mask_thread_o   (mask_thread),
      .mask_new_o      (mask_new),
      .cp_alloc_o      (cp_alloc),
      .cp_alloc_seq_o  (cp_alloc_seq),
      .cp_alloc_map_o  (cp_alloc_map),
      .squash_release_o(squash_release)
  );

  // Gather dispatch writes
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      disp_class[slot] = dispatch_o.slot[slot].dst_class;
      disp_arch[slot]  = dispatch_o.slot[slot].dst_arch;
      disp_preg[slot]  = dispatch_o.slot[slot].dst;
    end
  end

  // Map tables
  ysmt_map_table u_map_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .disp_valid_i    (dispatch_o.valid),
      .disp_thread_i   (dispatch_o.thread),
      .disp_write_i    (map_write),
      .disp_class_i    (disp_class),
      .disp_arch_i     (disp_arch),
      .disp_preg_i     (disp_preg),
      .walk_i          (walk_i),
      .restore_valid_i (map_restore_valid),
      .restore_thread_i(map_restore_thread),
      .restore_map_i   (map_restore),
      .int_map_o       (int_map),
      .fp_map_o        (fp_map)
  );

  // Releases from commit, walk-back and squashed R2 groups
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      release_list[slot] = commit_release_i[slot];
      release_list[Width+slot].valid = walk_i.valid && walk_i.slot[slot].valid;
      release_list[Width+slot].rclass = walk_i.slot[slot].rclass;
      release_list[Width+slot].preg = walk_i.slot[slot].new_preg;
      release_list[2*Width+slot] = squash_release[slot];
    end
  end

  // Free lists
  ysmt_free_list #(
      .NumPregs       (NumIntPregs),
      .RegClass       (RegInt),
      .FirstMapped    (1),
      .MappedPerThread(NumArchRegs - 1),
      .NumReleases    (NumReleases)
  ) u_int_free_list (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_thread_i   (r1_thread),
      .alloc_count_i    (r1_int_alloc),
      .cand_o           (int_cand),
      .cand_count_o     (int_cand_count),
      .cand_count_next_o(int_cand_next),
      .cand_any_next_o  (int_cand_any),
      .release_i        (release_list),
      .mask_preg_i      (disp_preg),
      .mask_slot_i      (int_mask_slot),
      .mask_after_i     (mask_after),
      .mask_thread_i    (mask_thread),
      .mask_new_i       (mask_new),
      .mask_clear_i     (cp_clear),
      .restore_i        (restore_i),
      .thread_regs_o    (int_regs_o),
      .free_o           (int_free)
  );

  ysmt_free_list #(
      .NumPregs       (NumFpPregs),
      .RegClass       (RegFp),
      .FirstMapped    (0),
      .MappedPerThread(NumArchRegs),
      .NumReleases    (NumReleases)
  ) u_fp_free_list (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_thread_i   (r1_thread),
      .alloc_count_i    (r1_fp_alloc),
      .cand_o           (fp_cand),
      .cand_count_o     (fp_cand_count),
      .cand_count_next_o(fp_cand_next),
      .cand_any_next_o  (fp_cand_any),
      .release_i        (release_list),
      .mask_preg_i      (disp_preg),
      .mask_slot_i      (fp_mask_slot),
      .mask_after_i     (mask_after),
      .mask_thread_i    (mask_thread),
      .mask_new_i       (mask_new),
      .mask_clear_i     (cp_clear),
      .restore_i        (restore_i),
      .thread_regs_o    (fp_regs_o),
      .free_o           (fp_free)
  );

  // Busy tables
  ysmt_busy_table #(
      .NumPregs(NumIntPregs),
      .RegClass(RegInt),
      .NumReads(NumSources)
  ) u_int_busy_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .busy_valid_i  (int_busy),
      .busy_preg_i   (disp_preg),
      .wakeup_i      (wakeup_i),
      .replay_apply_i(replay_apply_i),
      .read_preg_i   (src_preg),
      .read_ready_o  (int_ready),
      .read_poison_o (int_poison)
  );

  ysmt_busy_table #(
      .NumPregs(NumFpPregs),
      .RegClass(RegFp),
      .NumReads(NumSources)
  ) u_fp_busy_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .busy_valid_i  (fp_busy),
      .busy_preg_i   (disp_preg),
      .wakeup_i      (wakeup_i),
      .replay_apply_i(replay_apply_i),
      .read_preg_i   (src_preg),
      .read_ready_o  (fp_ready),
      .read_poison_o (fp_poison)
  );

  // Checkpoints
  ysmt_checkpoint #(
      .SnapshotW(SnapshotW)
  ) u_checkpoint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mode_static_i   (mode_static_i),
      .free_valid_o    (cp_free_valid),
      .free_id_o       (cp_free_id),
      .thread_full_o   (cp_thread_full),
      .active_o        (cp_active),
      .owner_o         (cp_owner),
      .alloc_i         (cp_alloc),
      .alloc_thread_i  (dispatch_o.thread),
      .alloc_seq_i     (cp_alloc_seq),
      .alloc_map_i     (cp_alloc_map),
      .cp_release_i    (cp_release_i),
      .restore_i       (restore_i),
      .flush_i         (flush_i),
      .release_o       (cp_clear),
      .restore_valid_o (map_restore_valid),
      .restore_thread_o(map_restore_thread),
      .restore_map_o   (map_restore)
  );

  // Assertions
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_accept_check
    `YSMT_ASSERT(AcceptWithinCount, fe_accept_o[thread] <= fe_count_i[thread])
    `YSMT_ASSERT(AcceptNeedsValid, fe_accept_o[thread] != '0 |-> fe_valid_i[thread])
  end

  `YSMT_ASSERT(IntAllocWithinCandidates, r1_int_alloc <= int_cand_count)
  `YSMT_ASSERT(FpAllocWithinCandidates, r1_fp_alloc <= fp_cand_count)
  `YSMT_ASSERT_KNOWN(DispatchValidKnown, dispatch_o.valid)

`ifndef SYNTHESIS
  // Mapped registers are never free
  localparam int unsigned PregSpace = 2 ** PregW;

  logic [PregSpace-1:0] int_mapped;
  logic [PregSpace-1:0] fp_mapped;

  always_comb begin
    int_mapped = '0;
    fp_mapped  = '0;
    // A map being restored still holds the wrong path, whose registers are already free
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (!(map_restore_valid && map_restore_thread == ThreadW'(thread))) begin
        for (int arch = 1; arch < NumArchRegs; arch++) begin
          int_mapped[int_map[thread][arch]] = 1'b1;
        end
        for (int arch = 0; arch < NumArchRegs; arch++) begin
          fp_mapped[fp_map[thread][arch]] = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (dispatch_o.slot[slot].valid && disp_class[slot] == RegInt) begin
        int_mapped[disp_preg[slot]] = 1'b1;
      end
      if (dispatch_o.slot[slot].valid && disp_class[slot] == RegFp) begin
        fp_mapped[disp_preg[slot]] = 1'b1;
      end
    end
  end

  `YSMT_ASSERT(IntMappedNotFree, (int_mapped & PregSpace'(int_free)) == '0)
  `YSMT_ASSERT(FpMappedNotFree, (fp_mapped & PregSpace'(fp_free)) == '0)
`endif

endmodule
