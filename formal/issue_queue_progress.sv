// The oldest ready entry of a thread is selected within a bound

module issue_queue_progress
  import ysmt_pkg::*;
#(
    localparam int unsigned Entries = 6,
    localparam int unsigned NumPorts = 2,
    localparam int unsigned WaitW = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input dispatch_t dispatch_i,
    input rob_idx_t [Width-1:0] rob_idx_i,
    input wakeup_t [NumWakeupBuses-1:0] wakeup_i,
    input flush_t [NumThreads-1:0] flush_i,
    input logic [NumThreads-1:0] div_idle_i,
    input load_status_t load_status_i,
    input logic [15:0] replay_threshold_i,
    input logic [15:0] replay_decay_i
);

  logic init;

  schedule_env #(
      .Queue  (QueueMq),
      .Entries(Entries)
  ) env (
      .clk_i,
      .rst_ni,
      .dispatch_i,
      .rob_idx_i,
      .wakeup_i,
      .flush_i,
      .div_idle_i,
      .load_status_i,
      .replay_threshold_i,
      .replay_decay_i,
      .init_o(init)
  );

  // Cycles in which a thread's oldest request, or the thread, was passed over
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    logic [Entries-1:0] oldest;
    thread_mask_t candidate;
    thread_mask_t winner;
    logic [Entries-1:0][WaitW-1:0] entry_wait_q;
    logic [NumThreads-1:0][WaitW-1:0] thread_wait_q;

    assign oldest = env.u_queue.gen_select[port].u_select.oldest;
    assign candidate = env.u_queue.gen_select[port].u_select.candidate;
    assign winner = env.u_queue.gen_select[port].u_select.winner;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_wait_q  <= '0;
        thread_wait_q <= '0;
      end else begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (oldest[entry] && !env.u_queue.grant[port][entry]) begin
            if (entry_wait_q[entry] != '1) begin
              entry_wait_q[entry] <= entry_wait_q[entry] + 1'b1;
            end
          end else begin
            entry_wait_q[entry] <= '0;
          end
        end
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (candidate[thread] && !winner[thread]) begin
            if (thread_wait_q[thread] != '1) begin
              thread_wait_q[thread] <= thread_wait_q[thread] + 1'b1;
            end
          end else begin
            thread_wait_q[thread] <= '0;
          end
        end
      end
    end

    // Helper invariant: a thread passed over holds the pointer in the next cycle
    thread_t pointer;
    assign pointer = env.u_queue.gen_select[port].u_select.pointer_q;

    for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry_helper
      helper_entry_pointer :
      assert property (@(posedge clk_i)
          init || entry_wait_q[entry] == '0 || pointer == env.u_queue.entry_q[entry].thread);
    end
    for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_helper
      helper_thread_pointer :
      assert property (@(posedge clk_i)
          init || thread_wait_q[thread] == '0 || pointer == thread_t'(thread));
    end

    // A thread with a request is granted within NumThreads cycles
    for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
      thread_granted :
      assert property (@(posedge clk_i) init || thread_wait_q[thread] < WaitW'(NumThreads));
    end

    // The oldest request of a thread is granted within NumThreads cycles while it stays the oldest
    for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
      oldest_granted :
      assert property (@(posedge clk_i) init || entry_wait_q[entry] < WaitW'(NumThreads));
    end
  end

endmodule
