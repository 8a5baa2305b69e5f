// Register busy table

`include "ysmt_assert.svh"

module ysmt_busy_table
  import ysmt_pkg::*;
#(
    parameter int unsigned NumPregs = NumIntPregs,
    parameter reg_class_e  RegClass = RegInt,
    parameter int unsigned NumReads = 2 * Width
) (
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Destinations dispatched this cycle
    input logic  [Width-1:0] busy_valid_i,
    input preg_t [Width-1:0] busy_preg_i,

    // Wakeup buses and the load status applied this cycle
    input wakeup_t       [NumWakeupBuses-1:0] wakeup_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the status and the bit of the applied load are used
    input replay_apply_t                      replay_apply_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Source reads with same-cycle bypass
    input  preg_t   [NumReads-1:0] read_preg_i,
    output logic    [NumReads-1:0] read_ready_o,
    output poison_t [NumReads-1:0] read_poison_o
);

  typedef struct packed {
    logic    ready;
    poison_t poison;
  } busy_entry_t;

  localparam busy_entry_t ReadyEntry = '{ready: 1'b1, poison: '0};

  busy_entry_t [NumPregs-1:0] entry_q;
  busy_entry_t [NumPregs-1:0] entry_d;
  busy_entry_t [NumPregs-1:0] entry_resolved;
  poison_t clear_bit;
  poison_t cancel_bit;

  // Split the applied status into a clear and a cancel
  assign clear_bit  = replay_apply_i.valid ? replay_apply_i.poison : '0;
  assign cancel_bit = replay_apply_i.status != LoadHit ? clear_bit : '0;

  // Clear the applied bit, or make its registers busy on a miss or conflict
  always_comb begin
    for (int preg = 0; preg < NumPregs; preg++) begin
      entry_resolved[preg] = entry_q[preg];
      entry_resolved[preg].poison = entry_q[preg].poison & ~clear_bit;
      if (|(entry_q[preg].poison & cancel_bit)) begin
        entry_resolved[preg] = '0;
      end
    end
  end

  // Mark woken registers ready, dispatched ones busy
  always_comb begin
    entry_d = entry_resolved;
    for (int bus = 0; bus < NumWakeupBuses; bus++) begin
      if (wakeup_i[bus].valid && wakeup_i[bus].rclass == RegClass) begin
        entry_d[wakeup_i[bus].tag].ready  = 1'b1;
        entry_d[wakeup_i[bus].tag].poison = wakeup_i[bus].poison & ~clear_bit;
      end
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (busy_valid_i[slot]) begin
        entry_d[busy_preg_i[slot]] = '0;
      end
    end
  end

  // Registered ready state has every register ready after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= {NumPregs{ReadyEntry}};
    end else begin
      entry_q <= entry_d;
    end
  end

  // Read with bypass from this cycle's buses and status
  always_comb begin
    for (int read = 0; read < NumReads; read++) begin
      read_ready_o[read]  = entry_resolved[read_preg_i[read]].ready;
      read_poison_o[read] = entry_resolved[read_preg_i[read]].poison;
      for (int bus = 0; bus < NumWakeupBuses; bus++) begin
        if (wakeup_i[bus].valid && wakeup_i[bus].rclass == RegClass &&
            wakeup_i[bus].tag == read_preg_i[read]) begin
          read_ready_o[read]  = 1'b1;
          read_poison_o[read] = wakeup_i[bus].poison & ~clear_bit;
        end
      end
    end
  end

  // Assertions
  for (genvar bus = 0; bus < NumWakeupBuses; bus++) begin : gen_bus_check
    `YSMT_ASSERT(WakeupNotCancelled,
                 wakeup_i[bus].valid && wakeup_i[bus].rclass == RegClass |->
                 (wakeup_i[bus].poison & cancel_bit) == '0)
    `YSMT_ASSERT(WakeupInPool,
                 wakeup_i[bus].valid && wakeup_i[bus].rclass == RegClass |->
                 32'(wakeup_i[bus].tag) < NumPregs)
    for (genvar slot = 0; slot < Width; slot++) begin : gen_slot
      `YSMT_ASSERT(WakeupNotDispatched,
                   wakeup_i[bus].valid && wakeup_i[bus].rclass == RegClass &&
                   busy_valid_i[slot] |-> wakeup_i[bus].tag != busy_preg_i[slot])
    end
  end

  for (genvar slot = 0; slot < Width; slot++) begin : gen_busy_check
    `YSMT_ASSERT(BusyInPool, busy_valid_i[slot] |-> 32'(busy_preg_i[slot]) < NumPregs)
    if (RegClass == RegInt) begin : gen_zero
      `YSMT_ASSERT(ZeroNeverBusy, busy_valid_i[slot] |-> busy_preg_i[slot] != '0)
    end
  end

endmodule
