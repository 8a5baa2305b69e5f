// Yola-SMT engine top

`include "ysmt_assert.svh"

module ysmt_engine
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Front-end channels
    input  logic      [NumThreads-1:0]            fe_valid_i,
    input  count_t    [NumThreads-1:0]            fe_count_i,
    input  fe_uop_t   [NumThreads-1:0][Width-1:0] fe_group_i,
    output count_t    [NumThreads-1:0]            fe_accept_o,
    output redirect_t [NumThreads-1:0]            redirect_o,

    // Issue ports
    output issue_t [NumIssuePorts-1:0] issue_o,

    // Completion and load status
    input cpl_t         [NumCplPorts-1:0] cpl_i,
    input load_status_t                   load_status_i,
    input logic         [ NumThreads-1:0] div_idle_i,
    input logic         [ NumThreads-1:0] sq_release_i,

    // Flush broadcast
    output flush_t [NumThreads-1:0] flush_o,

    // Retire port and its register-file reads
    output retire_t  [NumRetireSlots-1:0] retire_o,
    output rf_read_t [NumRetireSlots-1:0] rf_read_o,
    input  xlen_t    [NumRetireSlots-1:0] rf_read_data_i,

    // Interrupts
    input logic  [NumThreads-1:0] irq_i,
    input xlen_t [NumThreads-1:0] trap_vector_i,

    // APB slave
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,

    // Status
    output thread_status_t [NumThreads-1:0] status_o
);

  // Rename to commit
  dispatch_t dispatch;
  rob_alloc_t rob_alloc;
  logic [NumThreads-1:0][RobCountW-1:0] rob_count;
  logic [RobRowW:0] rob_free_rows;
  logic [NumThreads-1:0][RobBankW-1:0] rob_tail_room;
  thread_mask_t thread_block;

  // Recovery to rename
  preg_release_t [Width-1:0] commit_release;
  walk_t walk;
  restore_t restore;
  cp_release_t cp_release;
  sq_rewind_t [NumThreads-1:0] sq_rewind;
  flush_t [NumThreads-1:0] flush;

  // Scheduling
  wakeup_t [NumWakeupBuses-1:0] wakeup;
  logic [NumQueues-1:0][QueueCountW-1:0] queue_free;
  logic [2:0][QueueCountW-1:0] alu_port_load;
  logic [NumThreads-1:0][NumQueues-1:0][QueueCountW-1:0] queue_count;

  // Occupancy and control
  logic [NumThreads-1:0][PregW:0] int_regs;
  logic [NumThreads-1:0][PregW:0] fp_regs;
  thread_ctrl_t [NumThreads-1:0] thread_ctrl;
  thread_state_e [NumThreads-1:0] thread_state;
  logic [NumThreads-1:0][31:0] retired_count;
  logic [NumThreads-1:0][31:0] issued_count;
  logic [NumThreads-1:0][31:0] replayed_count;
  logic [NumThreads-1:0] replay_throttled;
  logic [15:0] replay_threshold;
  logic [15:0] replay_decay;
  rename_age_t rename_age;
  replay_apply_t replay_apply;

  // Shares, mode and throttles
  logic mode_static;
  thread_shares_t [NumThreads-1:0] shares;
  logic [NumThreads-1:0] miss_throttled;

  // Rename and dispatch
  ysmt_rename_dispatch u_rename_dispatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fe_valid_i      (fe_valid_i),
      .fe_count_i      (fe_count_i),
      .fe_group_i      (fe_group_i),
      .fe_accept_o     (fe_accept_o),
      .thread_block_i  (thread_block),
      .rob_count_i     (rob_count),
      .rob_free_rows_i (rob_free_rows),
      .rob_tail_room_i (rob_tail_room),
      .rob_alloc_i     (rob_alloc),
      .queue_free_i    (queue_free),
      .queue_count_i   (queue_count),
      .alu_port_load_i (alu_port_load),
      .wakeup_i        (wakeup),
      .mode_static_i   (mode_static),
      .shares_i        (shares),
      .thread_state_i  (thread_state),
      .miss_throttled_i(miss_throttled),
      .rename_age_i    (rename_age),
      .replay_apply_i  (replay_apply),
      .flush_i         (flush),
      .commit_release_i(commit_release),
      .walk_i          (walk),
      .restore_i       (restore),
      .cp_release_i    (cp_release),
      .sq_rewind_i     (sq_rewind),
      .sq_release_i    (sq_release_i),
      .dispatch_o      (dispatch),
      .int_regs_o      (int_regs),
      .fp_regs_o       (fp_regs)
  );

  // Reorder buffer, commit and recovery
  ysmt_commit_recovery u_commit_recovery (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_i      (dispatch),
      .rob_alloc_o     (rob_alloc),
      .rob_count_o     (rob_count),
      .rob_free_rows_o (rob_free_rows),
      .rob_tail_room_o (rob_tail_room),
      .thread_block_o  (thread_block),
      .cpl_i           (cpl_i),
      .replay_apply_i  (replay_apply),
      .mode_static_i   (mode_static),
      .miss_throttled_o(miss_throttled),
      .irq_i           (irq_i),
      .trap_vector_i   (trap_vector_i),
      .thread_ctrl_i   (thread_ctrl),
      .thread_state_o  (thread_state),
      .flush_o         (flush),
      .redirect_o      (redirect_o),
      .commit_release_o(commit_release),
      .walk_o          (walk),
      .restore_o       (restore),
      .cp_release_o    (cp_release),
      .sq_rewind_o     (sq_rewind),
      .retire_o        (retire_o),
      .rf_read_o       (rf_read_o),
      .rf_read_data_i  (rf_read_data_i)
  );

  // Issue queues, wakeup and issue registers
  ysmt_schedule u_schedule (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dispatch_i        (dispatch),
      .rob_alloc_i       (rob_alloc),
      .flush_i           (flush),
      .div_idle_i        (div_idle_i),
      .cpl_i             (cpl_i),
      .load_status_i     (load_status_i),
      .replay_threshold_i(replay_threshold),
      .replay_decay_i    (replay_decay),
      .issue_o           (issue_o),
      .wakeup_o          (wakeup),
      .queue_free_o      (queue_free),
      .alu_port_load_o   (alu_port_load),
      .queue_count_o     (queue_count),
      .replay_apply_o    (replay_apply),
      .replayed_count_o  (replayed_count),
      .replay_throttled_o(replay_throttled)
  );

  // Registers and counters
  ysmt_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .retire_i          (retire_o),
      .issue_i           (issue_o),
      .thread_state_i    (thread_state),
      .miss_throttled_i  (miss_throttled),
      .replay_throttled_i(replay_throttled),
      .replayed_count_i  (replayed_count),
      .mode_static_o     (mode_static),
      .shares_o          (shares),
      .thread_ctrl_o     (thread_ctrl),
      .retired_count_o   (retired_count),
      .issued_count_o    (issued_count),
      .replay_threshold_o(replay_threshold),
      .replay_decay_o    (replay_decay),
      .rename_age_o      (rename_age)
  );

  assign flush_o = flush;

  // Assemble status
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      status_o[thread].state            = thread_state[thread];
      status_o[thread].rob_count        = rob_count[thread];
      status_o[thread].iq0_count        = queue_count[thread][QueueIq0];
      status_o[thread].iq1_count        = queue_count[thread][QueueIq1];
      status_o[thread].mq_count         = queue_count[thread][QueueMq];
      status_o[thread].fq_count         = queue_count[thread][QueueFq];
      status_o[thread].int_regs         = int_regs[thread];
      status_o[thread].fp_regs          = fp_regs[thread];
      status_o[thread].retired          = retired_count[thread];
      status_o[thread].issued           = issued_count[thread];
      status_o[thread].replayed         = replayed_count[thread];
      status_o[thread].replay_throttled = replay_throttled[thread];
      status_o[thread].miss_throttled   = miss_throttled[thread];
    end
  end

  // Check that at most one thread is renamed per cycle
  logic [NumThreads-1:0] accepting;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      accepting[thread] = fe_accept_o[thread] != '0;
    end
  end

  `YSMT_ASSERT(OneThreadAccepts, $onehot0(accepting))

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_checks
    `YSMT_ASSERT(
        AcceptWithinGroup,
        accepting[thread] |-> fe_valid_i[thread] && fe_accept_o[thread] <= fe_count_i[thread])
    `YSMT_ASSERT(NoAcceptInRedirect, redirect_o[thread].valid |-> !accepting[thread])
  end

endmodule
