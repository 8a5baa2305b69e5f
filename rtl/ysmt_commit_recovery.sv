// Reorder buffer, commit and recovery

`include "ysmt_assert.svh"

module ysmt_commit_recovery
  import ysmt_pkg::*;
(
    input logic clk_i,
    // Reset-time assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch
    input  dispatch_t                                    dispatch_i,
    output rob_alloc_t                                   rob_alloc_o,
    output logic         [NumThreads-1:0][RobCountW-1:0] rob_count_o,
    output logic         [     RobRowW:0]                rob_free_rows_o,
    output logic         [NumThreads-1:0][ RobBankW-1:0] rob_tail_room_o,
    output thread_mask_t                                 thread_block_o,

    // Completions and applied load status
    input cpl_t          [NumCplPorts-1:0] cpl_i,
    input replay_apply_t                   replay_apply_i,

    // Mode and miss throttle
    input  logic                  mode_static_i,
    output logic [NumThreads-1:0] miss_throttled_o,

    // Interrupts and thread control
    input  logic          [NumThreads-1:0] irq_i,
    input  xlen_t         [NumThreads-1:0] trap_vector_i,
    input  thread_ctrl_t  [NumThreads-1:0] thread_ctrl_i,
    output thread_state_e [NumThreads-1:0] thread_state_o,

    // Recovery
    output flush_t        [NumThreads-1:0] flush_o,
    output redirect_t     [NumThreads-1:0] redirect_o,
    output preg_release_t [     Width-1:0] commit_release_o,
    output walk_t                          walk_o,
    output restore_t                       restore_o,
    output cp_release_t                    cp_release_o,
    output sq_rewind_t    [NumThreads-1:0] sq_rewind_o,

    // Retire port
    output retire_t  [NumRetireSlots-1:0] retire_o,
    output rf_read_t [NumRetireSlots-1:0] rf_read_o,
    input  xlen_t    [NumRetireSlots-1:0] rf_read_data_i
);

  localparam int unsigned CplBranch = int'(PortAluBr);

  // Thread queues
  seq_t [NumThreads-1:0] head;
  seq_t [NumThreads-1:0] tail;
  sq_idx_t [NumThreads-1:0] sq_next;
  logic cpl_branch_accept;

  // Head windows
  logic [NumThreads-1:0][Width-1:0] win_complete;
  logic [NumThreads-1:0][Width-1:0] win_exception;
  logic [NumThreads-1:0][Width-1:0] win_refetch;
  logic [NumThreads-1:0][Width-1:0] win_mispredict;
  logic [NumThreads-1:0][Width-1:0] win_serialize;
  logic [NumThreads-1:0][Width-1:0] win_wfi;
  logic [NumThreads-1:0][Width-1:0] win_missed;

  // Commit read port
  thread_t commit_thread;
  logic commit_valid;
  count_t commit_count;
  rob_idx_t [Width-1:0] commit_rob_idx;
  reg_class_e [Width-1:0] commit_dst_class;
  areg_t [Width-1:0] commit_dst_arch;
  preg_t [Width-1:0] commit_dst;
  preg_t [Width-1:0] commit_dst_old;
  logic [Width-1:0] commit_store;
  cause_t commit_cause;
  sq_idx_t commit_sq_idx;
  logic log_pop;
  logic park;
  logic commit_event;
  logic commit_event_kill;

  // Commit record
  logic rec_valid;
  thread_t rec_thread;
  logic [Width-1:0] rec_slot_valid;
  rob_idx_t [Width-1:0] rec_rob_idx;
  reg_class_e [Width-1:0] rec_dst_class;
  areg_t [Width-1:0] rec_dst_arch;
  preg_t [Width-1:0] rec_dst;
  logic [Width-1:0] rec_store;
  logic [Width-1:0] rec_mispredict;
  xlen_t rec_target;
  logic rec_trap;
  logic rec_intr;
  logic rec_refetch;
  logic rec_kill;
  logic rec_head_valid;
  cause_t rec_cause;
  seq_t rec_seq;
  sq_idx_t rec_sq_idx;

  // Head events and trace reads
  logic take_valid;
  thread_t take_thread;
  logic take_refetch;
  logic take_kill;
  seq_t take_seq;
  sq_idx_t take_sq_idx;
  logic trace_read;
  rob_row_t [RobBanks-1:0] trace_row;
  xlen_t [RobBanks-1:0] trace_pc;
  insn_t [RobBanks-1:0] trace_insn;
  xlen_t [RobBanks-1:0] trace_pred_npc;
  xlen_t trace_head_pc;

  // Recovery state
  logic [NumThreads-1:0] limit_valid;
  seq_t [NumThreads-1:0] limit_seq;
  logic [NumThreads-1:0] irq_pending;
  logic [NumThreads-1:0] kill_pending;
  xlen_t [NumThreads-1:0] log_target;
  logic [NumThreads-1:0] trunc_valid;
  seq_t [NumThreads-1:0] trunc_seq;
  sq_idx_t [NumThreads-1:0] trunc_sq_idx;
  thread_t walk_thread;
  seq_t walk_ptr;
  reg_class_e [Width-1:0] walk_dst_class;
  areg_t [Width-1:0] walk_dst_arch;
  preg_t [Width-1:0] walk_dst;
  preg_t [Width-1:0] walk_dst_old;
  logic branch_has_cp;
  cp_id_t branch_cp_id;
  sq_idx_t branch_sq_idx;

  // Storage
  ysmt_rob u_rob (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dispatch_i         (dispatch_i),
      .rob_alloc_o        (rob_alloc_o),
      .rob_count_o        (rob_count_o),
      .rob_free_rows_o    (rob_free_rows_o),
      .rob_tail_room_o    (rob_tail_room_o),
      .head_o             (head),
      .tail_o             (tail),
      .sq_next_o          (sq_next),
      .cpl_i              (cpl_i),
      .flush_i            (flush_o),
      .cpl_branch_accept_o(cpl_branch_accept),
      .replay_apply_i     (replay_apply_i),
      .win_complete_o     (win_complete),
      .win_exception_o    (win_exception),
      .win_refetch_o      (win_refetch),
      .win_mispredict_o   (win_mispredict),
      .win_serialize_o    (win_serialize),
      .win_wfi_o          (win_wfi),
      .win_missed_o       (win_missed),
      .commit_thread_i    (commit_thread),
      .commit_valid_i     (commit_valid),
      .commit_count_i     (commit_count),
      .commit_rob_idx_o   (commit_rob_idx),
      .commit_dst_class_o (commit_dst_class),
      .commit_dst_arch_o  (commit_dst_arch),
      .commit_dst_o       (commit_dst),
      .commit_dst_old_o   (commit_dst_old),
      .commit_store_o     (commit_store),
      .commit_cause_o     (commit_cause),
      .commit_sq_idx_o    (commit_sq_idx),
      .trunc_valid_i      (trunc_valid),
      .trunc_seq_i        (trunc_seq),
      .trunc_sq_idx_i     (trunc_sq_idx),
      .walk_thread_i      (walk_thread),
      .walk_ptr_i         (walk_ptr),
      .walk_dst_class_o   (walk_dst_class),
      .walk_dst_arch_o    (walk_dst_arch),
      .walk_dst_o         (walk_dst),
      .walk_dst_old_o     (walk_dst_old),
      .branch_idx_i       (cpl_i[CplBranch].rob_idx),
      .branch_has_cp_o    (branch_has_cp),
      .branch_cp_id_o     (branch_cp_id),
      .branch_sq_idx_o    (branch_sq_idx),
      .trace_read_i       (trace_read),
      .trace_row_i        (trace_row),
      .trace_pc_o         (trace_pc),
      .trace_insn_o       (trace_insn),
      .trace_pred_npc_o   (trace_pred_npc)
  );

  // Commit selection
  ysmt_rob_commit u_rob_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .static_mode_i     (mode_static_i),
      .head_i            (head),
      .tail_i            (tail),
      .sq_next_i         (sq_next),
      .win_complete_i    (win_complete),
      .win_exception_i   (win_exception),
      .win_refetch_i     (win_refetch),
      .win_mispredict_i  (win_mispredict),
      .win_serialize_i   (win_serialize),
      .win_wfi_i         (win_wfi),
      .win_missed_i      (win_missed),
      .limit_valid_i     (limit_valid),
      .limit_seq_i       (limit_seq),
      .irq_pending_i     (irq_pending),
      .kill_pending_i    (kill_pending),
      .log_target_i      (log_target),
      .commit_thread_o   (commit_thread),
      .commit_valid_o    (commit_valid),
      .commit_count_o    (commit_count),
      .commit_rob_idx_i  (commit_rob_idx),
      .commit_dst_class_i(commit_dst_class),
      .commit_dst_arch_i (commit_dst_arch),
      .commit_dst_i      (commit_dst),
      .commit_dst_old_i  (commit_dst_old),
      .commit_store_i    (commit_store),
      .commit_cause_i    (commit_cause),
      .commit_sq_idx_i   (commit_sq_idx),
      .log_pop_o         (log_pop),
      .park_o            (park),
      .event_o           (commit_event),
      .event_kill_o      (commit_event_kill),
      .rec_valid_o       (rec_valid),
      .rec_thread_o      (rec_thread),
      .rec_slot_valid_o  (rec_slot_valid),
      .rec_rob_idx_o     (rec_rob_idx),
      .rec_dst_class_o   (rec_dst_class),
      .rec_dst_arch_o    (rec_dst_arch),
      .rec_dst_o         (rec_dst),
      .rec_store_o       (rec_store),
      .rec_mispredict_o  (rec_mispredict),
      .rec_target_o      (rec_target),
      .rec_trap_o        (rec_trap),
      .rec_intr_o        (rec_intr),
      .rec_refetch_o     (rec_refetch),
      .rec_kill_o        (rec_kill),
      .rec_head_valid_o  (rec_head_valid),
      .rec_cause_o       (rec_cause),
      .rec_seq_o         (rec_seq),
      .rec_sq_idx_o      (rec_sq_idx),
      .commit_release_o  (commit_release_o),
      .miss_throttled_o  (miss_throttled_o)
  );

  // Retire port
  ysmt_retire u_retire (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_valid_i     (rec_valid),
      .rec_thread_i    (rec_thread),
      .rec_slot_valid_i(rec_slot_valid),
      .rec_rob_idx_i   (rec_rob_idx),
      .rec_dst_class_i (rec_dst_class),
      .rec_dst_arch_i  (rec_dst_arch),
      .rec_dst_i       (rec_dst),
      .rec_store_i     (rec_store),
      .rec_mispredict_i(rec_mispredict),
      .rec_target_i    (rec_target),
      .rec_trap_i      (rec_trap),
      .rec_intr_i      (rec_intr),
      .rec_refetch_i   (rec_refetch),
      .rec_kill_i      (rec_kill),
      .rec_head_valid_i(rec_head_valid),
      .rec_cause_i     (rec_cause),
      .rec_seq_i       (rec_seq),
      .rec_sq_idx_i    (rec_sq_idx),
      .take_valid_o    (take_valid),
      .take_thread_o   (take_thread),
      .take_refetch_o  (take_refetch),
      .take_kill_o     (take_kill),
      .take_seq_o      (take_seq),
      .take_sq_idx_o   (take_sq_idx),
      .trace_read_o    (trace_read),
      .trace_row_o     (trace_row),
      .trace_pc_i      (trace_pc),
      .trace_insn_i    (trace_insn),
      .trace_pred_npc_i(trace_pred_npc),
      .trace_head_pc_o (trace_head_pc),
      .trap_vector_i   (trap_vector_i),
      .retire_o        (retire_o),
      .rf_read_o       (rf_read_o),
      .rf_read_data_i  (rf_read_data_i)
  );

  // Recovery
  ysmt_recovery u_recovery (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cpl_branch_i       (cpl_i[CplBranch]),
      .cpl_branch_accept_i(cpl_branch_accept),
      .branch_has_cp_i    (branch_has_cp),
      .branch_cp_id_i     (branch_cp_id),
      .branch_sq_idx_i    (branch_sq_idx),
      .head_i             (head),
      .tail_i             (tail),
      .commit_thread_i    (commit_thread),
      .event_i            (commit_event),
      .event_kill_i       (commit_event_kill),
      .log_pop_i          (log_pop),
      .park_i             (park),
      .take_valid_i       (take_valid),
      .take_thread_i      (take_thread),
      .take_refetch_i     (take_refetch),
      .take_kill_i        (take_kill),
      .take_seq_i         (take_seq),
      .take_sq_idx_i      (take_sq_idx),
      .trace_head_pc_i    (trace_head_pc),
      .thread_ctrl_i      (thread_ctrl_i),
      .irq_i              (irq_i),
      .trap_vector_i      (trap_vector_i),
      .thread_state_o     (thread_state_o),
      .thread_block_o     (thread_block_o),
      .limit_valid_o      (limit_valid),
      .limit_seq_o        (limit_seq),
      .irq_pending_o      (irq_pending),
      .kill_pending_o     (kill_pending),
      .log_target_o       (log_target),
      .trunc_valid_o      (trunc_valid),
      .trunc_seq_o        (trunc_seq),
      .trunc_sq_idx_o     (trunc_sq_idx),
      .walk_thread_o      (walk_thread),
      .walk_ptr_o         (walk_ptr),
      .walk_dst_class_i   (walk_dst_class),
      .walk_dst_arch_i    (walk_dst_arch),
      .walk_dst_i         (walk_dst),
      .walk_dst_old_i     (walk_dst_old),
      .flush_o            (flush_o),
      .redirect_o         (redirect_o),
      .restore_o          (restore_o),
      .cp_release_o       (cp_release_o),
      .sq_rewind_o        (sq_rewind_o),
      .walk_o             (walk_o)
  );

`ifndef SYNTHESIS
  logic outputs_idle;
  logic retire_one_thread;
  logic retire_any;
  logic flush_any;
  logic redirect_any;

  always_comb begin
    retire_one_thread = 1'b1;
    retire_any = 1'b0;
    flush_any = 1'b0;
    redirect_any = 1'b0;
    for (int slot = 0; slot < NumRetireSlots; slot++) begin
      retire_any = retire_any || retire_o[slot].valid || rf_read_o[slot].valid;
      if (retire_o[slot].valid && retire_o[slot].thread != retire_o[0].thread) begin
        retire_one_thread = 1'b0;
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      flush_any = flush_any || flush_o[thread].valid || sq_rewind_o[thread].valid;
      redirect_any = redirect_any || redirect_o[thread].valid;
    end
    outputs_idle = !retire_any && !flush_any && !redirect_any && commit_release_o == '0 &&
        !walk_o.valid && !restore_o.valid && !cp_release_o.valid;
  end
`endif

  `YSMT_ASSERT(RetireOneThread, retire_one_thread)
  `YSMT_ASSERT(NoValidInReset, !rst_ni |-> outputs_idle, clk_i, 1'b1)

endmodule
