// Free list hand-out check

module ysmt_props_free_list
  import ysmt_pkg::*;
#(
    parameter int unsigned NumPregs = NumIntPregs,
    parameter int unsigned FirstFree = NumPregs
) (
    input logic clk_i,
    input logic rst_ni,

    // Hand-out, frees and the free set
    input count_t              alloc_count_i,
    input preg_t   [Width-1:0] cand_i,
    input logic    [NumPregs-1:0] freed_i,
    input logic    [NumPregs-1:0] free_i
);

  typedef logic [NumPregs-1:0] preg_vec_t;

  localparam preg_vec_t ResetFree = {NumPregs{1'b1}} << FirstFree;

  // Collect the registers handed out this cycle
  preg_vec_t allocated;
  logic distinct;

  always_comb begin
    allocated = '0;
    distinct  = 1'b1;
    for (int slot = 0; slot < Width; slot++) begin
      if (32'(alloc_count_i) > slot) begin
        if (32'(cand_i[slot]) >= NumPregs || allocated[cand_i[slot]]) begin
          distinct = 1'b0;
        end
        allocated = allocated | (preg_vec_t'(1) << cand_i[slot]);
      end
    end
  end

  // Keep the free set from hand-outs and frees only
  preg_vec_t expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= ResetFree;
    end else begin
      expected_q <= (expected_q & ~allocated) | freed_i;
    end
  end

  logic handed_once;
  logic none_lost;

  assign handed_once = distinct && (allocated & ~expected_q) == '0;
  assign none_lost   = free_i == expected_q;

  // Check hand-outs and the free set
`ifdef YSMT_FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (handed_once);
      assert (none_lost);
    end
  end
`else
  HandOutOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handed_once)
  else $error("[%0t] free list hands out %h, free were %h", $time, allocated, expected_q);

  NoneLost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) none_lost)
  else $error("[%0t] free list holds %h, expected %h", $time, free_i, expected_q);
`endif

endmodule
