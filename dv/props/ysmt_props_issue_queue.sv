// Issue queue properties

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
      issues_q <= '0;
    end else begin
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
    seq_t granted_seq;
    thread_t granted_thread;
    always_comb begin
      granted_seq = '0;
      granted_thread = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (grant_i[port][entry]) begin
          granted_seq = entry_uop_i[entry].seq;
          granted_thread = entry_uop_i[entry].thread;
        end
      end
    end

    PresentedAsItself :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_i[port].valid |-> select_i[port].uop.seq == granted_seq
        && select_i[port].uop.thread == granted_thread)
    else $error("[%0t] port %0d presented another micro-op than its grant_i", $time, port);
  end

  NoTwin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !twin)
  else $error("[%0t] two entries hold one micro-op", $time);

endmodule
