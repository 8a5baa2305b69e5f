// Port select

`include "ysmt_assert.svh"

module ysmt_select
  import ysmt_pkg::*;
#(
    parameter int unsigned Entries = Iq0Entries
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [Entries-1:0]              request_i,
    input logic         [Entries-1:0][Entries-1:0] older_i,
    input thread_mask_t [Entries-1:0]              thread_i,

    output logic [Entries-1:0] grant_o
);

  thread_t pointer_q;
  thread_t pointer_d;
  thread_mask_t [NumThreads-1:0] ahead;
  thread_mask_t candidate;
  thread_mask_t winner;
  logic [Entries-1:0] oldest;
  thread_t winner_thread;
  logic grant_valid;

  // Rank threads from the registered pointer
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int other = 0; other < NumThreads; other++) begin
        ahead[thread][other] = thread_t'(other - int'(pointer_q))
                             < thread_t'(thread - int'(pointer_q));
      end
    end
  end

  // Find the oldest request of each thread
  // The age matrix only links entries of one thread, so no thread mask is needed here.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      oldest[entry] = request_i[entry] && !(|(request_i & older_i[entry]));
    end
  end

  // Collect threads with a candidate
  always_comb begin
    candidate = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      candidate |= {NumThreads{request_i[entry]}} & thread_i[entry];
    end
  end

  // Pick the first candidate thread from the pointer
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      winner[thread] = candidate[thread] && !(|(candidate & ahead[thread]));
    end
  end

  // Grant the winner's oldest entry
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      grant_o[entry] = oldest[entry] && |(thread_i[entry] & winner);
    end
  end

  assign grant_valid = |candidate;

  // Move the pointer past the winner
  always_comb begin
    winner_thread = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      winner_thread |= {ThreadW{winner[thread]}} & thread_t'(thread);
    end
    pointer_d = grant_valid ? winner_thread + 1'b1 : pointer_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else begin
      pointer_q <= pointer_d;
    end
  end

  // Thread rotation wraps at a power of two
  if ((1 << ThreadW) != NumThreads) begin : gen_thread_count_check
    $error("NumThreads must be a power of two");
  end

  `YSMT_ASSERT(GrantOneHot, $onehot0(grant_o))
  `YSMT_ASSERT(GrantWasRequested, (grant_o & ~request_i) == '0)
  `YSMT_ASSERT(GrantWhenRequested, |request_i |-> |grant_o)
  `YSMT_ASSERT(WinnerOneHot, $onehot0(winner))

endmodule
