// Load-store unit load queue

`include "ysmt_assert.svh"

module ysmt_lsu_load_queue
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation and free
    input lq_vec_t     [NumThreads-1:0] alloc_i,
    input load_alloc_t [ LqEntries-1:0] alloc_data_i,
    input lq_vec_t     [NumThreads-1:0] free_i,
    input lq_idx_t     [NumThreads-1:0] head_i,

    // Load pipeline updates in A, M and W
    input load_issue_t  issue_i,
    input load_mark_t   mark_i,
    input load_finish_t finish_i,

    // Cache events, performed stores and store queue state
    input dc_line_t                      fill_i,
    input dc_line_t                      inval_i,
    input logic                          write_valid_i,
    input thread_t                       write_thread_i,
    input word_addr_t                    write_word_i,
    input sq_vec_t      [NumThreads-1:0] performed_i,
    input sq_point_t    [NumThreads-1:0] fence_i,
    input sq_point_t    [NumThreads-1:0] addrless_i,
    input thread_mask_t                  careful_i,

    // Searches of the pipelines in M
    input  load_search_t load_search_i,
    output logic         load_search_hit_o,
    input  line_search_t line_search_i,
    output logic         line_search_hit_o,

    // Park conditions of every entry
    output lq_vec_t [NumThreads-1:0] hold_fence_o,
    output lq_vec_t [NumThreads-1:0] hold_careful_o,

    // Load to execute again and the slot request
    input  logic         port_busy_i,
    output load_replay_t replay_o,
    output logic         slot_req_o,

    // State for allocation
    output lq_vec_t [NumThreads-1:0]                valid_o,
    output lq_vec_t [NumThreads-1:0]                done_o,
    output seq_t    [NumThreads-1:0][LqEntries-1:0] seq_o
);

  typedef logic [SlotWaitW-1:0] slot_wait_t;

  load_entry_t [NumThreads-1:0][LqEntries-1:0] entries_q;
  load_entry_t [NumThreads-1:0][LqEntries-1:0] entries_d;
  lq_vec_t [NumThreads-1:0] fill_line_q;
  lq_vec_t [NumThreads-1:0] fill_line_d;
  lq_vec_t [NumThreads-1:0] fill_any_q;
  lq_vec_t [NumThreads-1:0] fill_any_d;
  lq_point_t [NumThreads-1:0] incomplete;
  logic settle_q;
  thread_t settle_thread_q;
  lq_entry_t settle_entry_q;
  thread_t round_q;
  thread_t round_d;
  slot_wait_t slot_wait_q;
  slot_wait_t slot_wait_d;
  logic [SlotWait-2:0] slot_recent_q;

  // Compare fills, invalidations and other threads' writes with the line of every entry
  lq_vec_t [NumThreads-1:0] fill_match;
  lq_vec_t [NumThreads-1:0] snoop_match;

  always_comb begin
    line_addr_t line;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        line = addr_line(entries_q[thread][entry].addr);
        fill_match[thread][entry] = fill_i.valid && line == fill_i.line;
        snoop_match[thread][entry] = (inval_i.valid && line == inval_i.line) ||
            (write_valid_i && write_thread_i != ThreadW'(thread) &&
             line == word_line(write_word_i));
      end
    end
  end

  // Evaluate the fence and careful conditions of every entry
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        hold_fence_o[thread][entry] = fence_i[thread].valid &&
            sq_before(fence_i[thread].idx, entries_q[thread][entry].sq_idx);
        hold_careful_o[thread][entry] = careful_i[thread] &&
            ((addrless_i[thread].valid &&
              sq_before(addrless_i[thread].idx, entries_q[thread][entry].sq_idx)) ||
            (incomplete[thread].valid &&
             incomplete[thread].idx != {entries_q[thread][entry].wrap, lq_entry_t'(entry)}));
      end
    end
  end

  // Update the entries
  always_comb begin
    logic issued;
    logic marked;
    logic finished;
    entries_d   = entries_q;
    fill_line_d = fill_line_q | fill_match;
    fill_any_d  = fill_any_q | {NumThreads{{LqEntries{fill_i.valid}}}};
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        issued = issue_i.valid && issue_i.thread == ThreadW'(thread) &&
            issue_i.entry == lq_entry_t'(entry);
        marked = mark_i.valid && mark_i.thread == ThreadW'(thread) &&
            mark_i.entry == lq_entry_t'(entry);
        finished = finish_i.valid && finish_i.thread == ThreadW'(thread) &&
            finish_i.entry == lq_entry_t'(entry);

        // Mark loads that read a line another thread writes or the cache gives up
        if ((entries_q[thread][entry].reading || entries_q[thread][entry].performed) &&
            snoop_match[thread][entry]) begin
          entries_d[thread][entry].changed = 1'b1;
        end

        // Wake parked loads on their events
        if (entries_q[thread][entry].state == LoadParked) begin
          unique case (entries_q[thread][entry].reason)
            ParkMiss: begin
              if (fill_match[thread][entry]) begin
                entries_d[thread][entry].woken = 1'b1;
              end
            end
            ParkBusy: begin
              if (fill_i.valid) begin
                entries_d[thread][entry].woken = 1'b1;
              end
            end
            ParkOverlap: begin
              if (performed_i[thread][entries_q[thread][entry].wait_store]) begin
                entries_d[thread][entry].woken = 1'b1;
              end
            end
            default: ;
          endcase
        end

        // Enter A from the port or from the entry
        if (issued) begin
          entries_d[thread][entry].state = LoadFlight;
          entries_d[thread][entry].reading = 1'b0;
          entries_d[thread][entry].changed = 1'b0;
          entries_d[thread][entry].forwarded = 1'b0;
          entries_d[thread][entry].woken = 1'b0;
          entries_d[thread][entry].reason = ParkNone;
          fill_line_d[thread][entry] = 1'b0;
          fill_any_d[thread][entry] = 1'b0;
          if (issue_i.port) begin
            entries_d[thread][entry].rob_idx = issue_i.rob_idx;
            entries_d[thread][entry].dst_class = issue_i.dst_class;
            entries_d[thread][entry].dst = issue_i.dst;
            entries_d[thread][entry].addr = issue_i.addr;
            entries_d[thread][entry].size = issue_i.size;
            entries_d[thread][entry].zero_extend = issue_i.zero_extend;
            entries_d[thread][entry].fp = issue_i.fp;
            entries_d[thread][entry].mask = issue_i.mask;
          end
        end

        // Park in M, or start reading with the mark of a write in this cycle
        if (marked) begin
          if (mark_i.park) begin
            entries_d[thread][entry].state = LoadParked;
            entries_d[thread][entry].reason = mark_i.reason;
            entries_d[thread][entry].wait_store = mark_i.wait_store;
            entries_d[thread][entry].woken = mark_i.reason == ParkOverlap &&
                performed_i[thread][mark_i.wait_store];
          end else begin
            entries_d[thread][entry].reading = 1'b1;
            entries_d[thread][entry].changed = snoop_match[thread][entry];
            entries_d[thread][entry].forwarded = mark_i.forwarded;
            entries_d[thread][entry].source = mark_i.source;
          end
        end

        // Complete, park or give the load back in W
        if (finished) begin
          entries_d[thread][entry].reading = 1'b0;
          unique case (finish_i.outcome)
            FinishPerformed: begin
              entries_d[thread][entry].state = LoadDone;
              entries_d[thread][entry].performed = 1'b1;
            end
            FinishFault: entries_d[thread][entry].state = LoadDone;
            FinishMiss: begin
              entries_d[thread][entry].state = LoadParked;
              entries_d[thread][entry].reason = ParkMiss;
              entries_d[thread][entry].woken = fill_line_q[thread][entry] ||
                  fill_match[thread][entry];
              entries_d[thread][entry].changed = 1'b0;
            end
            FinishBusy: begin
              entries_d[thread][entry].state   = LoadParked;
              entries_d[thread][entry].reason  = ParkBusy;
              entries_d[thread][entry].woken   = fill_any_q[thread][entry] || fill_i.valid;
              entries_d[thread][entry].changed = 1'b0;
            end
            FinishRequeue: begin
              entries_d[thread][entry].state   = LoadParked;
              entries_d[thread][entry].reason  = ParkBusy;
              entries_d[thread][entry].woken   = 1'b1;
              entries_d[thread][entry].changed = 1'b0;
            end
            default: begin
              entries_d[thread][entry].state   = LoadIdle;
              entries_d[thread][entry].changed = 1'b0;
            end
          endcase
        end

        // Allocate at dispatch, free at commit or flush
        if (alloc_i[thread][entry]) begin
          entries_d[thread][entry] = '{
              valid: 1'b1,
              wrap: alloc_data_i[entry].wrap,
              seq: alloc_data_i[entry].seq,
              sq_idx: alloc_data_i[entry].sq_idx,
              state: LoadIdle,
              reason: ParkNone,
              dst_class: RegNone,
              size: Size1,
              default: '0
          };
        end
        if (free_i[thread][entry]) begin
          entries_d[thread][entry].valid = 1'b0;
          entries_d[thread][entry].state = LoadIdle;
          entries_d[thread][entry].reading = 1'b0;
          entries_d[thread][entry].performed = 1'b0;
        end
      end
    end
  end

  // Search the younger loads that read or have read bytes a store in M writes
  // The searches copy whole entries and read a few fields of each
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    load_entry_t candidate;
    logic younger;
    logic own_bytes;
    load_search_hit_o = 1'b0;
    for (int entry = 0; entry < LqEntries; entry++) begin
      candidate = entries_q[load_search_i.thread][entry];
      younger = !lq_before({candidate.wrap, lq_entry_t'(entry)}, load_search_i.bound);
      own_bytes = candidate.forwarded && (candidate.source == load_search_i.sq_idx ||
                                          sq_before(load_search_i.sq_idx, candidate.source));
      if (load_search_i.valid && candidate.valid && (candidate.reading || candidate.performed) &&
          younger && !own_bytes && addr_word(
              candidate.addr
          ) == load_search_i.word && (candidate.mask & load_search_i.mask) != '0) begin
        load_search_hit_o = 1'b1;
      end
    end
  end

  // Search the younger loads on the line of a performing load for a changed mark
  always_comb begin
    load_entry_t candidate;
    line_search_hit_o = 1'b0;
    for (int entry = 0; entry < LqEntries; entry++) begin
      candidate = entries_q[line_search_i.thread][entry];
      if (line_search_i.valid && candidate.valid &&
          (candidate.reading || candidate.performed) && candidate.changed &&
          lq_before(
              line_search_i.lq_idx, {candidate.wrap, lq_entry_t'(entry)}
          ) && addr_line(
              candidate.addr
          ) == line_search_i.line) begin
        line_search_hit_o = 1'b1;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Find each thread's oldest load that has not completed
  always_comb begin
    lq_vec_t  open;
    lq_pick_t oldest;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        open[entry] = entries_q[thread][entry].valid && entries_q[thread][entry].state != LoadDone;
      end
      oldest = lq_first(open, head_i[thread][LqEntryW-1:0]);
      incomplete[thread] = '{
          valid: oldest.valid,
          idx: {entries_q[thread][oldest.entry].wrap, oldest.entry}
      };
    end
  end

  // Collect the ready parked loads
  // A load that parked in M is held back in its W cycle, because it is not ready before W+1.
  lq_vec_t [NumThreads-1:0] ready;
  logic ready_any;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        unique case (entries_q[thread][entry].reason)
          ParkFence: ready[thread][entry] = !hold_fence_o[thread][entry];
          ParkCareful: ready[thread][entry] = !hold_careful_o[thread][entry];
          default: ready[thread][entry] = entries_q[thread][entry].woken;
        endcase
        ready[thread][entry] = ready[thread][entry] && entries_q[thread][entry].valid &&
            entries_q[thread][entry].state == LoadParked &&
            !(settle_q && settle_thread_q == ThreadW'(thread) &&
              settle_entry_q == lq_entry_t'(entry));
      end
    end
    ready_any = ready != '0;
  end

  // Pick the load that executes again: threads in round-robin order, oldest first in a thread
  lq_pick_t pick;
  thread_t  pick_thread;

  always_comb begin
    lq_pick_t oldest;
    thread_t  thread;
    pick = '0;
    pick_thread = round_q;
    for (int step = NumThreads - 1; step >= 0; step--) begin
      thread = round_q + ThreadW'(step);
      oldest = lq_first(ready[thread], head_i[thread][LqEntryW-1:0]);
      if (oldest.valid) begin
        pick = oldest;
        pick_thread = thread;
      end
    end
  end

  assign replay_o = '{
          valid: pick.valid,
          thread: pick_thread,
          entry: pick.entry,
          fields: entries_q[pick_thread][pick.entry]
      };

  // Move the round past the thread whose load enters A, even when a flush drops it there
  logic replay_taken;

  assign replay_taken = pick.valid && !port_busy_i;
  assign round_d = replay_taken ? pick_thread + ThreadW'(1) : round_q;

  // Count the cycles that begin with a ready load and find the port taken, up to SlotWait
  assign slot_wait_d = !ready_any ? '0 :
      (port_busy_i && 32'(slot_wait_q) < SlotWait) ? slot_wait_q + slot_wait_t'(1) : slot_wait_q;
  assign slot_req_o = 32'(slot_wait_q) == SlotWait && slot_recent_q == '0;

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        entries_q[thread] <= '0;
      end
      fill_line_q <= '0;
      fill_any_q <= '0;
      settle_q <= 1'b0;
      settle_thread_q <= '0;
      settle_entry_q <= '0;
      round_q <= '0;
      slot_wait_q <= '0;
      slot_recent_q <= '0;
    end else begin
      entries_q <= entries_d;
      fill_line_q <= fill_line_d;
      fill_any_q <= fill_any_d;
      settle_q <= mark_i.valid && mark_i.park;
      settle_thread_q <= mark_i.thread;
      settle_entry_q <= mark_i.entry;
      round_q <= round_d;
      slot_wait_q <= slot_wait_d;
      slot_recent_q <= {slot_recent_q[SlotWait-3:0], slot_req_o};
    end
  end

  // State for allocation
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < LqEntries; entry++) begin
        valid_o[thread][entry] = entries_q[thread][entry].valid;
        done_o[thread][entry]  = entries_q[thread][entry].state == LoadDone;
        seq_o[thread][entry]   = entries_q[thread][entry].seq;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The checks read the state fields of whole entries
  /* verilator lint_off UNUSEDSIGNAL */
  load_entry_t issue_entry;
  load_entry_t mark_entry;
  load_entry_t finish_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_entry  = entries_q[issue_i.thread][issue_i.entry];
  assign mark_entry   = entries_q[mark_i.thread][mark_i.entry];
  assign finish_entry = entries_q[finish_i.thread][finish_i.entry];

  `YSMT_ASSERT(IssueFromPortIdle,
               issue_i.valid && issue_i.port |-> issue_entry.valid && issue_entry.state == LoadIdle)
  `YSMT_ASSERT(
      IssueFromEntryParked,
      issue_i.valid && !issue_i.port |-> issue_entry.valid && issue_entry.state == LoadParked)
  `YSMT_ASSERT(MarkInFlight, mark_i.valid |-> mark_entry.valid && mark_entry.state == LoadFlight)
  `YSMT_ASSERT(FinishInFlight,
               finish_i.valid |-> finish_entry.valid && finish_entry.state == LoadFlight)
  `YSMT_ASSERT(PickedAlive, replay_o.valid |-> replay_o.fields.valid)
  `YSMT_ASSERT(ReplayWhenPortFree, replay_taken && issue_i.valid |-> !issue_i.port)

  // The core leaves the second cycle after a slot request free
  logic [1:0] slot_lead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_lead_q <= '0;
    end else begin
      slot_lead_q <= {slot_lead_q[0], slot_req_o};
    end
  end

  `YSMT_ASSERT(SlotRequestHonoured, slot_lead_q[1] |-> !port_busy_i)

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_check
    for (genvar entry = 0; entry < LqEntries; entry++) begin : gen_entry
      `YSMT_ASSERT(AllocFreeEntry, alloc_i[thread][entry] |-> !entries_q[thread][entry].valid)
      `YSMT_ASSERT(ParkedWithReason,
                   entries_q[thread][entry].state == LoadParked |->
                   entries_q[thread][entry].reason != ParkNone)
      `YSMT_ASSERT(
          ReadingInFlight,
          entries_q[thread][entry].reading |-> entries_q[thread][entry].state == LoadFlight)
    end
  end
`endif

endmodule
