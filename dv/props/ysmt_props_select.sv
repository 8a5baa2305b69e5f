// Select progress properties

module ysmt_props_select
  import ysmt_pkg::*;
#(
    parameter int unsigned Entries = Iq0Entries
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [Entries-1:0] oldest_i,
    input logic         [Entries-1:0] grant_i,
    input thread_mask_t               candidate_i,
    input thread_mask_t               winner_i
);

  localparam int unsigned WaitW = $clog2(NumThreads + 1) + 1;

  logic [Entries-1:0][WaitW-1:0] entry_wait_q;
  logic [NumThreads-1:0][WaitW-1:0] thread_wait_q;

  // Count the cycles in which a candidate_i was passed over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_wait_q  <= '0;
      thread_wait_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (oldest_i[entry] && !grant_i[entry]) begin
          if (entry_wait_q[entry] != '1) begin
            entry_wait_q[entry] <= entry_wait_q[entry] + 1'b1;
          end
        end else begin
          entry_wait_q[entry] <= '0;
        end
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (candidate_i[thread] && !winner_i[thread]) begin
          if (thread_wait_q[thread] != '1) begin
            thread_wait_q[thread] <= thread_wait_q[thread] + 1'b1;
          end
        end else begin
          thread_wait_q[thread] <= '0;
        end
      end
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
    ThreadGranted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        thread_wait_q[thread] < WaitW'(NumThreads))
    else $error("[%0t] thread %0d passed over %0d times", $time, thread, NumThreads);
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    OldestGranted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_wait_q[entry] < WaitW'(NumThreads))
    else
      $error("[%0t] oldest_i request in entry %0d passed over %0d times", $time, entry, NumThreads);
  end

endmodule
