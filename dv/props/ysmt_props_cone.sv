// Replay cone properties

module ysmt_props_cone
  import ysmt_pkg::*;
#(
    parameter int unsigned Entries  = Iq0Entries,
    parameter int unsigned NumPorts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0][Entries-1:0] grant_i,
    input logic [ Entries-1:0]              entry_cancel_i,
    input logic [NumPorts-1:0]              issue_valid_i,
    input logic [NumPorts-1:0]              dropped_i
);

  logic [NumPorts-1:0][Entries-1:0] grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_i;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    DroppedOnlyCone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_valid_i[port] || dropped_i[port] |-> dropped_i[port] == |(grant_q[port] & entry_cancel_i))
    else
      $error(
          "[%0t] port %0d dropped_i a micro-op outside the cone, or kept one inside", $time, port
      );
  end

endmodule
