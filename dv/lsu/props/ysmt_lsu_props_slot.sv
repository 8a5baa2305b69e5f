// Slot request check

module ysmt_lsu_props_slot
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Parked loads, the load port and the request
    input logic ready_any_i,
    input logic port_busy_i,
    input logic replay_valid_i,
    input logic slot_req_i
);

  // Count the cycles that begin with a ready parked load and find the port taken
  logic [SlotWaitW-1:0] wait_q;
  logic [ SlotWait-2:0] recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      recent_q <= '0;
    end else begin
      if (!ready_any_i) begin
        wait_q <= '0;
      end else if (port_busy_i && 32'(wait_q) < SlotWait) begin
        wait_q <= wait_q + 1'b1;
      end
      recent_q <= {recent_q[SlotWait-3:0], slot_req_i};
    end
  end

  logic spaced;
  logic exact;
  logic conserving;

  assign spaced = !slot_req_i || recent_q == '0;
  assign exact = slot_req_i == (32'(wait_q) == SlotWait && recent_q == '0);
  assign conserving = port_busy_i || !ready_any_i || replay_valid_i;

  // Check the spacing, the rule of the request and the pick in a free cycle
`ifdef YSMT_FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (spaced);
      assert (exact);
      assert (conserving);
    end
  end
`else
  SlotRequestSpaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spaced)
  else $error("[%0t] slot request within %0d cycles of the last one", $time, SlotWait);

  SlotRequestExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exact)
  else $error("[%0t] slot request %b, wait count %0d", $time, slot_req_i, wait_q);

  ReplayInFreeCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conserving)
  else $error("[%0t] free load port left unused with a ready parked load", $time);
`endif

endmodule
