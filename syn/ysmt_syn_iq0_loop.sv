// IQ0 wakeup loop harness

module ysmt_syn_iq0_loop
  import ysmt_pkg::*;
#(
    localparam int unsigned FirstOtherBus = 32'(BusAlu1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input dispatch_t  dispatch_i,
    input rob_alloc_t rob_alloc_i,

    // Buses driven outside IQ0
    input wakeup_t [NumWakeupBuses-1:FirstOtherBus] other_wakeup_i,

    // Flush and select masks
    input flush_t  [NumThreads-1:0] flush_i,
    input logic    [NumThreads-1:0] div_idle_i,
    input poison_t [NumThreads-1:0] poison_mask_i,
    input replay_apply_t             replay_apply_i,

    // Selected micro-ops and their wakeups
    output issue_t  [1:0] select_o,
    output wakeup_t [1:0] wake_o,

    // Occupancy
    output logic [            1:0][QueueCountW-1:0] port_load_o,
    output logic [ NumThreads-1:0][QueueCountW-1:0] thread_count_o,
    output logic [QueueCountW-1:0]                  free_o
);

  wakeup_t [NumWakeupBuses-1:0] wakeup;

  // Feed the ALU buses back from the own grants
  // The wakeups are taken from the queue outputs directly, as in the cluster, so the
  // ready to select to tag compare loop ends on the ready flops of this queue.
  always_comb begin
    wakeup = '0;
    wakeup[BusAlu0] = wake_o[0];
    wakeup[BusAluBr] = wake_o[1];
    for (int bus = FirstOtherBus; bus < NumWakeupBuses; bus++) begin
      wakeup[bus] = other_wakeup_i[bus];
    end
  end

  ysmt_issue_queue #(
      .Queue  (QueueIq0),
      .Entries(Iq0Entries)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dispatch_i    (dispatch_i),
      .rob_alloc_i   (rob_alloc_i),
      .wakeup_i      (wakeup),
      .flush_i       (flush_i),
      .div_idle_i    (div_idle_i),
      .poison_mask_i (poison_mask_i),
      .replay_apply_i(replay_apply_i),
      .select_o      (select_o),
      .wake_o        (wake_o),
      .port_load_o   (port_load_o),
      .thread_count_o(thread_count_o),
      .free_o        (free_o)
  );

endmodule
