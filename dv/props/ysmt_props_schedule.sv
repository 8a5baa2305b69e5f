// Schedule cluster properties

// Replay cone, conservation and per-entry issue checks of one issue queue
module ysmt_props_issue_queue
  import ysmt_pkg::*;
#(
    parameter int unsigned Entries  = Iq0Entries,
    parameter int unsigned NumPorts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [   Width-1:0]              slot_here_i,
    input logic       [   Width-1:0][Entries-1:0] slot_target_i,
    input logic       [ Entries-1:0]              valid_i,
    input logic       [ Entries-1:0]              valid_next_i,
    input logic       [ Entries-1:0]              issued_i,
    input logic       [ Entries-1:0]              ready1_i,
    input logic       [ Entries-1:0]              ready2_i,
    input logic       [ Entries-1:0]              cancel1_i,
    input logic       [ Entries-1:0]              cancel2_i,
    input logic       [ Entries-1:0]              write_i,
    input logic       [ Entries-1:0]              kill_i,
    input logic       [ Entries-1:0]              entry_cancel_i,
    input logic       [ Entries-1:0]              load_retry_i,
    input issue_uop_t [ Entries-1:0]              entry_uop_i,
    input logic       [NumPorts-1:0][Entries-1:0] grant_i,
    input issue_t     [NumPorts-1:0]              select_i
);

  logic [Entries-1:0] spared;
  logic [Entries-1:0] spared_q;
  logic [Entries-1:0] presented;
  logic [Entries-1:0] waiting_again;
  logic [Entries-1:0][1:0] issues_q;
  logic twin;

  // Find issued entries without the bit of a miss or conflict applied now
  assign spared = valid_i & issued_i & ~entry_cancel_i & ~load_retry_i;
  assign waiting_again = entry_cancel_i | load_retry_i;

  // Find entries presented on a port
  always_comb begin
    presented = '0;
    for (int port = 0; port < NumPorts; port++) begin
      presented |= grant_i[port] & {Entries{select_i[port].valid}};
    end
  end

  // Count presentations since the entry was written or sent back to waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spared_q <= '0;
      issues_q <= '0;
    end else begin
      spared_q <= spared;
      for (int entry = 0; entry < Entries; entry++) begin
        if (write_i[entry] || waiting_again[entry]) begin
          issues_q[entry] <= '0;
        end else if (presented[entry] && issues_q[entry] != 2'd3) begin
          issues_q[entry] <= issues_q[entry] + 2'd1;
        end
      end
    end
  end

  // Look for two valid entries with one name
  always_comb begin
    twin = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      for (int second = first + 1; second < Entries; second++) begin
        if (valid_i[first] && valid_i[second]
            && entry_uop_i[first].thread == entry_uop_i[second].thread
            && entry_uop_i[first].seq == entry_uop_i[second].seq) begin
          twin = 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < Width; slot++) begin : gen_slot
    WrittenOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_here_i[slot] |-> $onehot(
        slot_target_i[slot]
    ))
    else $error("[%0t] slot %0d not written into exactly one entry", $time, slot);
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    SparedNotWaiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        spared[entry] |=> !(valid_i[entry] && !issued_i[entry]))
    else $error("[%0t] entry %0d returned to waiting without the cancelled bit", $time, entry);

    ReadyKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[entry] |=> !valid_i[entry]
        || (!$past(
        ready1_i[entry] && !cancel1_i[entry]
    ) || ready1_i[entry]) && (!$past(
        ready2_i[entry] && !cancel2_i[entry]
    ) || ready2_i[entry]))
    else $error("[%0t] entry %0d lost a ready source without the cancelled bit", $time, entry);

    StaysInPlace :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[entry] && valid_next_i[entry] |=>
        $stable(
        entry_uop_i[entry].seq
    ) && $stable(
        entry_uop_i[entry].thread
    ))
    else $error("[%0t] entry %0d changed its micro-op while valid", $time, entry);

    PresentedOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        presented[entry] |-> issues_q[entry] == 2'd0)
    else $error("[%0t] entry %0d presented twice", $time, entry);

    LeavesIssued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[entry] && !valid_next_i[entry] |-> kill_i[entry] || issues_q[entry] == 2'd1)
    else $error("[%0t] entry %0d left without exactly one presentation", $time, entry);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    issue_uop_t granted_uop;
    always_comb begin
      granted_uop = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (grant_i[port][entry]) begin
          granted_uop = entry_uop_i[entry];
        end
      end
    end

    PresentedAsItself :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_i[port].valid |-> select_i[port].uop.seq == granted_uop.seq
        && select_i[port].uop.thread == granted_uop.thread)
    else $error("[%0t] port %0d presented another micro-op than its grant_i", $time, port);
  end

  NoTwin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !twin)
  else $error("[%0t] two entries hold one micro-op", $time);

endmodule

// Issue registers drop exactly the micro-ops whose entry carries the cancelled bit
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

// A thread's oldest request is granted within NumThreads cycles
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

bind ysmt_issue_queue ysmt_props_issue_queue #(
    .Entries (Entries),
    .NumPorts(NumPorts)
) u_props_issue_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slot_here_i   (slot_here),
    .slot_target_i (slot_target),
    .valid_i       (valid_q),
    .valid_next_i  (valid_d),
    .issued_i      (issued_q),
    .ready1_i      (ready1_q),
    .ready2_i      (ready2_q),
    .cancel1_i     (cancel1),
    .cancel2_i     (cancel2),
    .write_i       (write),
    .kill_i        (kill),
    .entry_cancel_i(entry_cancel),
    .load_retry_i  (load_retry),
    .entry_uop_i   (entry_uop),
    .grant_i       (grant),
    .select_i      (select_o)
);

bind ysmt_select ysmt_props_select #(
    .Entries(Entries)
) u_props_select (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .oldest_i   (oldest),
    .grant_i    (grant_o),
    .candidate_i(candidate),
    .winner_i   (winner)
);

bind ysmt_schedule ysmt_props_cone #(
    .Entries (Iq0Entries),
    .NumPorts(2)
) u_props_cone_iq0 (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_iq0.grant),
    .entry_cancel_i(u_iq0.entry_cancel),
    .issue_valid_i ({issue_o[PortAluBr].valid, issue_o[PortAlu0].valid}),
    .dropped_i     (dropped[PortAluBr:PortAlu0])
);

bind ysmt_schedule ysmt_props_cone #(
    .Entries (Iq1Entries),
    .NumPorts(2)
) u_props_cone_iq1 (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_iq1.grant),
    .entry_cancel_i(u_iq1.entry_cancel),
    .issue_valid_i ({issue_o[PortMdu].valid, issue_o[PortAlu1].valid}),
    .dropped_i     (dropped[PortMdu:PortAlu1])
);

bind ysmt_schedule ysmt_props_cone #(
    .Entries (MqEntries),
    .NumPorts(2)
) u_props_cone_mq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_mq.grant),
    .entry_cancel_i(u_mq.entry_cancel),
    .issue_valid_i ({issue_o[PortStore].valid, issue_o[PortLoad].valid}),
    .dropped_i     (dropped[PortStore:PortLoad])
);

bind ysmt_schedule ysmt_props_cone #(
    .Entries (FqEntries),
    .NumPorts(1)
) u_props_cone_fq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_fq.grant),
    .entry_cancel_i(u_fq.entry_cancel),
    .issue_valid_i (issue_o[PortFp].valid),
    .dropped_i     (dropped[PortFp])
);
