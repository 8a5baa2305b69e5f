// Wakeup buses

`include "ysmt_assert.svh"

module ysmt_wakeup
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fixed-latency wakeups of the micro-ops selected this cycle
    input wakeup_t alu0_wake_i,
    input wakeup_t alu_br_wake_i,
    input wakeup_t alu1_wake_i,
    input wakeup_t mul_wake_i,
    input wakeup_t load_wake_i,
    input wakeup_t fp_wake_i,

    // Late completions and flushes
    input cpl_t                    divide_cpl_i,
    input cpl_t                    refill_cpl_i,
    input flush_t [NumThreads-1:0] flush_i,

    // Applied load status and the poison bit of this cycle's load bus
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the status and the bit of the applied load are used
    input replay_apply_t replay_apply_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input poison_t       load_poison_i,

    output wakeup_t [NumWakeupBuses-1:0] wakeup_o
);

  localparam int unsigned LoadStages = WakeDelayLoad;
  localparam int unsigned MulStages = WakeDelayMul;
  localparam int unsigned FpStages = WakeDelayFp;

  wakeup_t [LoadStages-1:0] load_q;
  wakeup_t [LoadStages-1:0] load_d;
  wakeup_t [MulStages-1:0] mul_q;
  wakeup_t [MulStages-1:0] mul_d;
  wakeup_t [FpStages-1:0] fp_q;
  wakeup_t [FpStages-1:0] fp_d;
  wakeup_t divide_q;
  wakeup_t divide_d;
  wakeup_t refill_q;
  wakeup_t refill_d;
  poison_t cancel_bit;
  poison_t clear_bit;

  // Drop a wakeup whose producer is flushed this cycle
  function automatic wakeup_t live(wakeup_t wake, flush_t [NumThreads-1:0] flush);
    wakeup_t result;
    result = wake;
    result.valid = wake.valid && !seq_killed(flush[wake.thread], wake.seq);
    return result;
  endfunction

  // Resolve the bit applied in S+1, the only one a delayed wakeup carries
  function automatic wakeup_t resolve(wakeup_t wake, poison_t cancel, poison_t clear);
    wakeup_t result;
    result = wake;
    result.valid = wake.valid && !(|(wake.poison & cancel));
    result.poison = wake.poison & ~clear;
    return result;
  endfunction

  assign clear_bit = replay_apply_i.valid ? replay_apply_i.poison : '0;
  assign cancel_bit = replay_apply_i.status != LoadHit ? clear_bit : '0;

  // Turn a late completion into a wakeup
  // Status and branch fields of a completion are for the ROB, not for wakeup.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wakeup_t late_wake(cpl_t cpl);
    wakeup_t result;
    result.valid = cpl.valid && cpl.dst_class != RegNone;
    result.rclass = cpl.dst_class;
    result.tag = cpl.dst;
    result.thread = cpl.thread;
    result.seq = cpl.seq;
    result.poison = '0;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Advance the delay lines
  always_comb begin
    load_d[0] = live(load_wake_i, flush_i);
    load_d[1] = live(resolve(load_q[0], cancel_bit, clear_bit), flush_i);
    for (int stage = 2; stage < LoadStages; stage++) begin
      load_d[stage] = live(load_q[stage-1], flush_i);
    end
    mul_d[0] = live(mul_wake_i, flush_i);
    mul_d[1] = live(resolve(mul_q[0], cancel_bit, clear_bit), flush_i);
    for (int stage = 2; stage < MulStages; stage++) begin
      mul_d[stage] = live(mul_q[stage-1], flush_i);
    end
    fp_d[0] = live(fp_wake_i, flush_i);
    for (int stage = 1; stage < FpStages; stage++) begin
      fp_d[stage] = live(fp_q[stage-1], flush_i);
    end
    divide_d = live(late_wake(divide_cpl_i), flush_i);
    refill_d = live(late_wake(refill_cpl_i), flush_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
      mul_q <= '0;
      fp_q <= '0;
      divide_q <= '0;
      refill_q <= '0;
    end else begin
      load_q <= load_d;
      mul_q <= mul_d;
      fp_q <= fp_d;
      divide_q <= divide_d;
      refill_q <= refill_d;
    end
  end

  // Drive the buses
  // The ALU buses come straight from select to close the back-to-back loop. The queues
  // already drop winners killed in the select cycle, so no flush check sits here.
  // The FP bus is driven in S+1 and is dropped with its port when its bit is cancelled.
  always_comb begin
    wakeup_o[BusAlu0] = alu0_wake_i;
    wakeup_o[BusAluBr] = alu_br_wake_i;
    wakeup_o[BusAlu1] = alu1_wake_i;
    wakeup_o[BusMul] = live(mul_q[MulStages-1], flush_i);
    wakeup_o[BusLoad] = live(load_q[LoadStages-1], flush_i);
    wakeup_o[BusLoad].poison = load_poison_i;
    wakeup_o[BusFp] = live(resolve(fp_q[FpStages-1], cancel_bit, '0), flush_i);
    wakeup_o[BusDiv] = live(divide_q, flush_i);
    wakeup_o[BusRefill] = live(refill_q, flush_i);
  end

  for (genvar bus = 0; bus < NumWakeupBuses; bus++) begin : gen_bus_checks
    `YSMT_ASSERT(
        NoKilledWakeup,
        wakeup_o[bus].valid |-> !seq_killed(flush_i[wakeup_o[bus].thread], wakeup_o[bus].seq))
    `YSMT_ASSERT(WakeupHasClass, wakeup_o[bus].valid |-> wakeup_o[bus].rclass != RegNone)
    `YSMT_ASSERT_KNOWN(WakeupValidKnown, wakeup_o[bus].valid)
    `YSMT_ASSERT(NoCancelledWakeup, wakeup_o[bus].valid |-> (wakeup_o[bus].poison & cancel_bit) == '0)
  end

  `YSMT_ASSERT(MulBusClean, wakeup_o[BusMul].valid |-> wakeup_o[BusMul].poison == '0)
  `YSMT_ASSERT(LoadBusOwnBit, wakeup_o[BusLoad].valid |-> $onehot(wakeup_o[BusLoad].poison))

  if (WakeDelayAlu != 0 || FpStages != 1 || MulStages < 2 || LoadStages < 2) begin : gen_delay_check
    $error("wakeup delays do not match the bus structure");
  end

endmodule
