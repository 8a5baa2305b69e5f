// Schedule cluster

`include "ysmt_assert.svh"

module ysmt_schedule
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input dispatch_t  dispatch_i,
    input rob_alloc_t rob_alloc_i,

    // Flush, execution and load status
    input flush_t       [ NumThreads-1:0] flush_i,
    input logic         [ NumThreads-1:0] div_idle_i,
    input cpl_t         [NumCplPorts-1:0] cpl_i,
    input load_status_t                   load_status_i,

    // Replay throttle settings
    input logic [15:0] replay_threshold_i,
    input logic [15:0] replay_decay_i,

    // Issue ports and wakeup buses
    output issue_t  [ NumIssuePorts-1:0] issue_o,
    output wakeup_t [NumWakeupBuses-1:0] wakeup_o,

    // Occupancy
    output logic [NumQueues-1:0][QueueCountW-1:0] queue_free_o,
    output logic [2:0][QueueCountW-1:0] alu_port_load_o,
    output logic [NumThreads-1:0][NumQueues-1:0][QueueCountW-1:0] queue_count_o,

    // Applied load status, replay counters and throttle
    output replay_apply_t                        replay_apply_o,
    output logic          [NumThreads-1:0][31:0] replayed_count_o,
    output logic          [NumThreads-1:0]       replay_throttled_o
);

  issue_t [NumIssuePorts-1:0] select;
  wakeup_t [NumIssuePorts-1:0] port_wake;
  poison_t [NumIssuePorts-1:0] select_poison;
  logic [NumIssuePorts-1:0] dropped;
  replay_apply_t replay_apply;
  poison_t [NumThreads-1:0] poison_mask;
  poison_t load_poison;
  logic [NumQueues-1:0][NumThreads-1:0][QueueCountW-1:0] thread_count;
  logic [1:0][QueueCountW-1:0] iq0_port_load;
  logic [1:0][QueueCountW-1:0] iq1_port_load;

  // Only the ALU port loads steer binding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][QueueCountW-1:0] mq_port_load;
  logic [0:0][QueueCountW-1:0] fq_port_load;
  /* verilator lint_on UNUSEDSIGNAL */

  // Integer queue 0
  ysmt_issue_queue #(
      .Queue  (QueueIq0),
      .Entries(Iq0Entries)
  ) u_iq0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dispatch_i    (dispatch_i),
      .rob_alloc_i   (rob_alloc_i),
      .wakeup_i      (wakeup_o),
      .flush_i       (flush_i),
      .div_idle_i    (div_idle_i),
      .poison_mask_i (poison_mask),
      .replay_apply_i(replay_apply),
      .select_o      (select[PortAluBr:PortAlu0]),
      .wake_o        (port_wake[PortAluBr:PortAlu0]),
      .port_load_o   (iq0_port_load),
      .thread_count_o(thread_count[QueueIq0]),
      .free_o        (queue_free_o[QueueIq0])
  );

  // Integer queue 1
  ysmt_issue_queue #(
      .Queue  (QueueIq1),
      .Entries(Iq1Entries)
  ) u_iq1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dispatch_i    (dispatch_i),
      .rob_alloc_i   (rob_alloc_i),
      .wakeup_i      (wakeup_o),
      .flush_i       (flush_i),
      .div_idle_i    (div_idle_i),
      .poison_mask_i (poison_mask),
      .replay_apply_i(replay_apply),
      .select_o      (select[PortMdu:PortAlu1]),
      .wake_o        (port_wake[PortMdu:PortAlu1]),
      .port_load_o   (iq1_port_load),
      .thread_count_o(thread_count[QueueIq1]),
      .free_o        (queue_free_o[QueueIq1])
  );

  // Memory queue
  ysmt_issue_queue #(
      .Queue  (QueueMq),
      .Entries(MqEntries)
  ) u_mq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dispatch_i    (dispatch_i),
      .rob_alloc_i   (rob_alloc_i),
      .wakeup_i      (wakeup_o),
      .flush_i       (flush_i),
      .div_idle_i    (div_idle_i),
      .poison_mask_i (poison_mask),
      .replay_apply_i(replay_apply),
      .select_o      (select[PortStore:PortLoad]),
      .wake_o        (port_wake[PortStore:PortLoad]),
      .port_load_o   (mq_port_load),
      .thread_count_o(thread_count[QueueMq]),
      .free_o        (queue_free_o[QueueMq])
  );

  // FP queue
  ysmt_issue_queue #(
      .Queue  (QueueFq),
      .Entries(FqEntries)
  ) u_fq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dispatch_i    (dispatch_i),
      .rob_alloc_i   (rob_alloc_i),
      .wakeup_i      (wakeup_o),
      .flush_i       (flush_i),
      .div_idle_i    (div_idle_i),
      .poison_mask_i (poison_mask),
      .replay_apply_i(replay_apply),
      .select_o      (select[PortFp:PortFp]),
      .wake_o        (port_wake[PortFp:PortFp]),
      .port_load_o   (fq_port_load),
      .thread_count_o(thread_count[QueueFq]),
      .free_o        (queue_free_o[QueueFq])
  );

  // Wakeup buses
  ysmt_wakeup u_wakeup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alu0_wake_i  (port_wake[PortAlu0]),
      .alu_br_wake_i(port_wake[PortAluBr]),
      .alu1_wake_i  (port_wake[PortAlu1]),
      .mul_wake_i   (port_wake[PortMdu]),
      .load_wake_i  (port_wake[PortLoad]),
      .fp_wake_i    (port_wake[PortFp]),
      .divide_cpl_i (cpl_i[CplDiv]),
      .refill_cpl_i (cpl_i[CplRefill]),
      .flush_i       (flush_i),
      .replay_apply_i(replay_apply),
      .load_poison_i (load_poison),
      .wakeup_o      (wakeup_o)
  );

  // Issue registers
  always_comb begin
    for (int port = 0; port < NumIssuePorts; port++) begin
      select_poison[port] = port_wake[port].poison;
    end
  end

  ysmt_issue_stage u_issue_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .select_i       (select),
      .select_poison_i(select_poison),
      .flush_i        (flush_i),
      .replay_apply_i (replay_apply),
      .issue_o        (issue_o),
      .dropped_o      (dropped)
  );

  // Replay unit
  ysmt_replay u_replay (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_i           (issue_o),
      .dropped_i         (dropped),
      .flush_i           (flush_i),
      .load_status_i     (load_status_i),
      .replay_threshold_i(replay_threshold_i),
      .replay_decay_i    (replay_decay_i),
      .load_poison_o     (load_poison),
      .apply_o           (replay_apply),
      .poison_mask_o     (poison_mask),
      .replayed_count_o  (replayed_count_o),
      .throttled_o       (replay_throttled_o)
  );

  assign replay_apply_o = replay_apply;

  // Occupancy outputs
  assign alu_port_load_o[PortAlu0]  = iq0_port_load[0];
  assign alu_port_load_o[PortAluBr] = iq0_port_load[1];
  assign alu_port_load_o[PortAlu1]  = iq1_port_load[0];

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        queue_count_o[thread][queue] = thread_count[queue][thread];
      end
    end
  end

  // Early completions are read by the ROB, not here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{cpl_i[CplDiv-1:0], iq1_port_load[1]};
  /* verilator lint_on UNUSEDSIGNAL */

  `YSMT_ASSERT(StoreWakesNothing, !port_wake[PortStore].valid)

endmodule
