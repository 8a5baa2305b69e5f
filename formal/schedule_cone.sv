// Replay stays inside the cone of the applied load

module schedule_cone
  import ysmt_pkg::*;
#(
    localparam int unsigned Entries = 6,
    localparam int unsigned NumPorts = 2,
    localparam port_e FirstPort = PortLoad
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

  // Issued entries that keep no bit of a miss or conflict applied now
  logic [Entries-1:0] spared_q;
  logic [NumPorts-1:0][Entries-1:0] grant_q;
  logic [Entries-1:0] ready1_kept_q;
  logic [Entries-1:0] ready2_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spared_q <= '0;
      grant_q <= '0;
      ready1_kept_q <= '0;
      ready2_kept_q <= '0;
    end else begin
      spared_q <= env.u_queue.valid_q & env.u_queue.issued_q & ~env.u_queue.entry_cancel
                & ~env.u_queue.load_retry;
      grant_q <= env.u_queue.grant;
      ready1_kept_q <= env.u_queue.valid_q & env.u_queue.ready1_q & ~env.u_queue.cancel1;
      ready2_kept_q <= env.u_queue.valid_q & env.u_queue.ready2_q & ~env.u_queue.cancel2;
    end
  end

  // A spared entry is never waiting again in the next cycle
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    spared_not_waiting :
    assert property (@(posedge clk_i)
        init || !spared_q[entry] || !env.u_queue.valid_q[entry] || env.u_queue.issued_q[entry]);

    // A ready source without the cancelled bit stays ready
    ready_kept :
    assert property (@(posedge clk_i)
        init || !env.u_queue.valid_q[entry]
        || ((!ready1_kept_q[entry] || env.u_queue.ready1_q[entry])
        && (!ready2_kept_q[entry] || env.u_queue.ready2_q[entry])));
  end

  // The issue register drops exactly the micro-ops whose entry carries the cancelled bit
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    localparam int unsigned IssuePort = int'(FirstPort) + port;
    logic live;
    logic cone;
    assign live = env.issue[IssuePort].valid || env.dropped[IssuePort];
    assign cone = |(grant_q[port] & env.u_queue.entry_cancel);
    dropped_only_cone :
    assert property (@(posedge clk_i) init || !live || env.dropped[IssuePort] == cone);

    // Helper invariants: the issue register holds its entry's poison
    poison_t entry_poison;
    always_comb begin
      entry_poison = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        entry_poison |= {PoisonW{grant_q[port][entry]}} & env.u_queue.entry_poison[entry];
      end
    end
    held_entry :
    assert property (@(posedge clk_i) init || !env.u_stage.valid_q[IssuePort] || ($countones(
        grant_q[port]
    ) == 1 && |(grant_q[port] & env.u_queue.valid_q & env.u_queue.issued_q)));
    held_poison :
    assert property (@(posedge clk_i)
        init || !env.u_stage.valid_q[IssuePort] || env.u_stage.poison_q[IssuePort] == entry_poison);
  end

endmodule
