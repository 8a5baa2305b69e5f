// An issue queue neither loses nor duplicates a micro-op

module issue_queue_conserve
  import ysmt_pkg::*;
#(
    localparam int unsigned Entries  = 6,
    localparam int unsigned NumPorts = 2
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

  // Presentations of every entry since it was written or sent back to waiting
  logic [Entries-1:0] presented;
  logic [Entries-1:0] waiting_again;
  logic [Entries-1:0] kept_q;
  logic [Entries-1:0][1:0] issues_q;
  seq_t [Entries-1:0] seq_q;
  thread_t [Entries-1:0] thread_q;
  logic twin;

  always_comb begin
    presented = '0;
    for (int port = 0; port < NumPorts; port++) begin
      presented |= env.u_queue.grant[port] & {Entries{env.queue_select[port].valid}};
    end
  end

  assign waiting_again = env.u_queue.entry_cancel | env.u_queue.load_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q   <= '0;
      issues_q <= '0;
    end else begin
      kept_q <= env.u_queue.valid_q & env.u_queue.valid_d;
      for (int entry = 0; entry < Entries; entry++) begin
        if (env.u_queue.write[entry] || waiting_again[entry]) begin
          issues_q[entry] <= '0;
        end else if (presented[entry] && issues_q[entry] != 2'd3) begin
          issues_q[entry] <= issues_q[entry] + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Entries; entry++) begin
      seq_q[entry] <= env.u_queue.entry_q[entry].seq;
      thread_q[entry] <= env.u_queue.entry_q[entry].thread;
    end
  end

  // Look for two valid entries with one name
  always_comb begin
    twin = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      for (int second = first + 1; second < Entries; second++) begin
        if (env.u_queue.valid_q[first] && env.u_queue.valid_q[second]
            && env.u_queue.entry_q[first].thread == env.u_queue.entry_q[second].thread
            && env.u_queue.entry_q[first].seq == env.u_queue.entry_q[second].seq) begin
          twin = 1'b1;
        end
      end
    end
  end

  // A dispatched micro-op is written into exactly one entry
  for (genvar slot = 0; slot < Width; slot++) begin : gen_slot
    written_once :
    assert property (@(posedge clk_i) init || !env.u_queue.slot_here[slot] || $countones(
        env.u_queue.slot_target[slot]
    ) == 1);
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    // It stays in its entry with its name until it leaves
    stays_in_place :
    assert property (@(posedge clk_i)
        init || !kept_q[entry] || (env.u_queue.valid_q[entry]
        && env.u_queue.entry_q[entry].seq == seq_q[entry]
        && env.u_queue.entry_q[entry].thread == thread_q[entry]));

    // It is presented at most once until it is sent back to waiting
    presented_once :
    assert property (@(posedge clk_i) init || !presented[entry] || issues_q[entry] == 2'd0);

    // It leaves only when killed or after exactly one presentation
    leaves_issued :
    assert property (@(posedge clk_i)
        init || !env.u_queue.valid_q[entry] || env.u_queue.valid_d[entry]
        || env.u_queue.kill[entry] || issues_q[entry] == 2'd1);

    // Helper invariant: a valid entry is issued exactly when it was presented
    helper_issued_count :
    assert property (@(posedge clk_i)
        init || !env.u_queue.valid_q[entry]
        || issues_q[entry] == {1'b0, env.u_queue.issued_q[entry]});
  end

  // A port presents the micro-op of its granted entry
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    issue_uop_t granted_uop;
    always_comb begin
      granted_uop = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (env.u_queue.grant[port][entry]) begin
          granted_uop = env.u_queue.entry_uop[entry];
        end
      end
    end
    presented_as_itself :
    assert property (@(posedge clk_i)
        init || !env.queue_select[port].valid
        || (env.queue_select[port].uop.seq == granted_uop.seq
        && env.queue_select[port].uop.thread == granted_uop.thread));
  end

  // No second entry holds the same micro-op
  no_twin :
  assert property (@(posedge clk_i) init || !twin);

endmodule
