// Retire order check

module ysmt_props_retire
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Retire port and the sequence number of its group one cycle earlier
    input retire_t [NumRetireSlots-1:0] retire_i,
    input seq_t                         read_seq_i
);

  // Align the sequence number with the retire port
  seq_t retire_seq_q;
  seq_t [NumThreads-1:0] next_q;
  seq_t [NumThreads-1:0] next_d;
  thread_t thread;
  logic [$clog2(NumRetireSlots+1)-1:0] retired;
  logic in_order;

  assign thread = retire_i[0].thread;

  // Count the slots that retire an instruction
  always_comb begin
    retired = '0;
    for (int slot = 0; slot < NumRetireSlots; slot++) begin
      if (retire_i[slot].valid && !retire_i[slot].trap) begin
        retired = retired + 1'b1;
      end
    end
  end

  // Expect every group at the end of the previous one of its thread
  // A trap slot names the oldest micro-op, whose number the next micro-op of the thread takes again.
  always_comb begin
    next_d = next_q;
    if (retire_i[0].valid) begin
      next_d[thread] = retire_seq_q + seq_t'(retired);
    end
  end

  assign in_order = !retire_i[0].valid || retire_seq_q == next_q[thread];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_seq_q <= '0;
      next_q <= '0;
    end else begin
      retire_seq_q <= read_seq_i;
      next_q <= next_d;
    end
  end

  // Check the retire order of every thread
`ifdef YSMT_FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (in_order);
    end
  end
`else
  RetireInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_order)
  else $error("[%0t] thread %0d retires sequence %0d where %0d was next", $time, thread,
              retire_seq_q, next_q[thread]);
`endif

endmodule
