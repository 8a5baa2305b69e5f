// Load-store unit store queue

`include "ysmt_assert.svh"

module ysmt_lsu_store_queue
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation, commit and free
    input sq_vec_t      [NumThreads-1:0] alloc_i,
    input store_alloc_t [ SqEntries-1:0] alloc_data_i,
    input sq_vec_t      [NumThreads-1:0] commit_i,
    input sq_vec_t      [NumThreads-1:0] free_i,
    input sq_idx_t      [NumThreads-1:0] head_i,

    // Store pipeline write in A
    input store_write_t write_i,

    // Forwarding search in M and the forwarded data in W
    input  store_search_t search_i,
    output store_match_t  match_o,
    input  thread_t       forward_thread_i,
    input  sq_entry_t     forward_entry_i,
    output xlen_t         forward_data_o,
    output byte_mask_t    forward_mask_o,

    // Drain
    input store_group_t                   send_i,
    input store_group_t                   answer_i,
    input cache_answer_e                  answer_kind_i,
    input sq_vec_t       [NumThreads-1:0] pass_i,
    input dc_line_t                       fill_i,

    // Entries and per-thread summaries
    output store_entry_t [NumThreads-1:0][SqEntries-1:0] entries_o,
    output sq_vec_t      [NumThreads-1:0][SqEntries-1:0] same_word_o,
    output sq_vec_t      [NumThreads-1:0][SqEntries-1:0] older_o,
    output sq_point_t    [NumThreads-1:0]                fence_o,
    output sq_point_t    [NumThreads-1:0]                addrless_o,
    output sq_vec_t      [NumThreads-1:0]                valid_o,
    output sq_vec_t      [NumThreads-1:0]                committed_o,
    output sq_vec_t      [NumThreads-1:0]                performed_o,
    output seq_t         [NumThreads-1:0][SqEntries-1:0] seq_o
);

  store_entry_t [NumThreads-1:0][SqEntries-1:0] entries_q;
  store_entry_t [NumThreads-1:0][SqEntries-1:0] entries_d;
  sq_vec_t [NumThreads-1:0][SqEntries-1:0] same_word_q;
  sq_vec_t [NumThreads-1:0][SqEntries-1:0] same_word_d;
  sq_vec_t [NumThreads-1:0][SqEntries-1:0] older_q;
  sq_vec_t [NumThreads-1:0][SqEntries-1:0] older_d;
  sq_vec_t [NumThreads-1:0] fill_line_q;
  sq_vec_t [NumThreads-1:0] fill_line_d;
  sq_vec_t [NumThreads-1:0] fill_any_q;
  sq_vec_t [NumThreads-1:0] fill_any_d;

  // Compare the written word with the thread's addressed stores
  sq_vec_t write_same;

  always_comb begin
    for (int entry = 0; entry < SqEntries; entry++) begin
      write_same[entry] = entries_q[write_i.thread][entry].valid &&
          entries_q[write_i.thread][entry].addressed && !entries_q[write_i.thread][entry].faulted &&
          entries_q[write_i.thread][entry].word == write_i.word &&
          sq_entry_t'(entry) != write_i.entry && !write_i.faulted;
    end
  end

  // Compare the fill with the lines of the stores
  sq_vec_t [NumThreads-1:0] fill_match;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        fill_match[thread][entry] = fill_i.valid &&
            word_line(entries_q[thread][entry].word) == fill_i.line;
      end
    end
  end

  // Update the entries
  always_comb begin
    logic sent;
    logic answered;
    entries_d   = entries_q;
    same_word_d = same_word_q;
    fill_line_d = fill_line_q | fill_match;
    fill_any_d  = fill_any_q | {NumThreads{{SqEntries{fill_i.valid}}}};
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        sent = send_i.valid && send_i.thread == ThreadW'(thread) && send_i.entries[entry];
        answered = answer_i.valid && answer_i.thread == ThreadW'(thread) && answer_i.entries[entry];

        // Drain state
        if (commit_i[thread][entry]) begin
          entries_d[thread][entry].committed = 1'b1;
        end
        // Count fills from the request cycle on
        if (sent) begin
          entries_d[thread][entry].state = StoreSent;
          fill_line_d[thread][entry] = fill_match[thread][entry];
          fill_any_d[thread][entry] = fill_i.valid;
        end
        if (answered) begin
          unique case (answer_kind_i)
            CacheDone, CacheError: entries_d[thread][entry].state = StorePerformed;
            CacheMiss:
            entries_d[thread][entry].state = fill_line_q[thread][entry] ||
                fill_match[thread][entry] ? StoreWait : StoreMiss;
            CacheBusy:
            entries_d[thread][entry].state = fill_any_q[thread][entry] || fill_i.valid ?
                StoreWait : StoreBusy;
            default: entries_d[thread][entry].state = StoreWait;
          endcase
        end
        if (pass_i[thread][entry]) begin
          entries_d[thread][entry].state = StorePerformed;
        end

        // Wake parked stores on a fill
        if (entries_q[thread][entry].state == StoreMiss && fill_match[thread][entry]) begin
          entries_d[thread][entry].state = StoreWait;
        end
        if (entries_q[thread][entry].state == StoreBusy && fill_i.valid) begin
          entries_d[thread][entry].state = StoreWait;
        end

        // Address, mask and data from the store pipeline
        if (write_i.valid && write_i.thread == ThreadW'(thread) &&
            write_i.entry == sq_entry_t'(entry)) begin
          entries_d[thread][entry].addressed = 1'b1;
          entries_d[thread][entry].faulted = write_i.faulted;
          entries_d[thread][entry].word = write_i.word;
          entries_d[thread][entry].mask = write_i.mask;
          entries_d[thread][entry].data = write_i.data;
          same_word_d[thread][entry] = write_same;
        end
        if (write_i.valid && write_i.thread == ThreadW'(thread) && write_same[entry]) begin
          same_word_d[thread][entry][write_i.entry] = 1'b1;
        end

        // Allocate at dispatch
        if (alloc_i[thread][entry]) begin
          entries_d[thread][entry] = '{
              valid: 1'b1,
              wrap: alloc_data_i[entry].wrap,
              fence: alloc_data_i[entry].fence,
              seq: alloc_data_i[entry].seq,
              lq_idx: alloc_data_i[entry].lq_idx,
              state: StoreWait,
              default: '0
          };
        end

        // Free at release or flush
        if (free_i[thread][entry]) begin
          entries_d[thread][entry].valid = 1'b0;
          entries_d[thread][entry].committed = 1'b0;
          entries_d[thread][entry].addressed = 1'b0;
          entries_d[thread][entry].state = StoreWait;
        end
        if (alloc_i[thread][entry] || free_i[thread][entry]) begin
          same_word_d[thread][entry] = '0;
          for (int other = 0; other < SqEntries; other++) begin
            same_word_d[thread][other][entry] = 1'b0;
          end
        end
      end
    end
  end

  // Keep the age matrix: a dispatched entry is younger than every allocated entry and than the
  // entries dispatched before it in the same cycle
  always_comb begin
    older_d = older_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        if (alloc_i[thread][entry]) begin
          for (int other = 0; other < SqEntries; other++) begin
            older_d[thread][entry][other] = entries_q[thread][other].valid ||
                (alloc_i[thread][other] &&
                 sq_before(
              {alloc_data_i[other].wrap, sq_entry_t'(other)},
              {alloc_data_i[entry].wrap, sq_entry_t'(entry)}
            ));
          end
        end
      end
      for (int entry = 0; entry < SqEntries; entry++) begin
        for (int other = 0; other < SqEntries; other++) begin
          if (alloc_i[thread][other] && !alloc_i[thread][entry]) begin
            older_d[thread][entry][other] = 1'b0;
          end
        end
      end
    end
  end

  // Forwarding search: the youngest older unperformed store that overlaps the load
  sq_vec_t search_hit;
  sq_pick_t search_pick;
  byte_mask_t search_mask;
  logic search_wrap;

  always_comb begin
    for (int entry = 0; entry < SqEntries; entry++) begin
      search_hit[entry] = entries_q[search_i.thread][entry].valid &&
          !entries_q[search_i.thread][entry].fence &&
          entries_q[search_i.thread][entry].addressed &&
          !entries_q[search_i.thread][entry].faulted &&
          entries_q[search_i.thread][entry].state != StorePerformed &&
          sq_before({entries_q[search_i.thread][entry].wrap, sq_entry_t'(entry)}, search_i.bound) &&
          entries_q[search_i.thread][entry].word == search_i.word &&
          (entries_q[search_i.thread][entry].mask & search_i.mask) != '0;
    end
    search_pick = sq_last(search_hit, search_i.bound[SqEntryW-1:0]);
    search_mask = entries_q[search_i.thread][search_pick.entry].mask;
    search_wrap = entries_q[search_i.thread][search_pick.entry].wrap;
    match_o = '{
        overlap: search_i.valid && search_pick.valid,
        full: (search_mask & search_i.mask) == search_i.mask,
        entry: search_pick.entry,
        idx: {search_wrap, search_pick.entry}
    };
  end

  assign forward_data_o = entries_q[forward_thread_i][forward_entry_i].data;
  assign forward_mask_o = entries_q[forward_thread_i][forward_entry_i].mask;

  // Find the oldest unpassed fence and the oldest store not presented yet
  always_comb begin
    sq_vec_t  fences;
    sq_vec_t  addrless;
    sq_pick_t fence_pick;
    sq_pick_t addrless_pick;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        fences[entry] = entries_q[thread][entry].valid && entries_q[thread][entry].fence &&
            entries_q[thread][entry].state != StorePerformed;
        addrless[entry] = entries_q[thread][entry].valid && !entries_q[thread][entry].fence &&
            !entries_q[thread][entry].addressed;
      end
      fence_pick = sq_first(fences, head_i[thread][SqEntryW-1:0]);
      addrless_pick = sq_first(addrless, head_i[thread][SqEntryW-1:0]);
      fence_o[thread] = '{
          valid: fence_pick.valid,
          idx: {entries_q[thread][fence_pick.entry].wrap, fence_pick.entry}
      };
      addrless_o[thread] = '{
          valid: addrless_pick.valid,
          idx: {entries_q[thread][addrless_pick.entry].wrap, addrless_pick.entry}
      };
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        entries_q[thread] <= '0;
      end
      same_word_q <= '0;
      older_q <= '0;
      fill_line_q <= '0;
      fill_any_q <= '0;
    end else begin
      entries_q <= entries_d;
      same_word_q <= same_word_d;
      older_q <= older_d;
      fill_line_q <= fill_line_d;
      fill_any_q <= fill_any_d;
    end
  end

  // Outputs
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        valid_o[thread][entry] = entries_q[thread][entry].valid;
        committed_o[thread][entry] = entries_q[thread][entry].committed;
        performed_o[thread][entry] = entries_q[thread][entry].state == StorePerformed;
        seq_o[thread][entry] = entries_q[thread][entry].seq;
      end
    end
  end

  assign entries_o = entries_q;
  assign same_word_o = same_word_q;
  assign older_o = older_q;

  // Assertions
`ifndef SYNTHESIS
  // The check reads a few fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  store_entry_t write_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_entry = entries_q[write_i.thread][write_i.entry];

  `YSMT_ASSERT(StoreWriteAllocated,
               write_i.valid |-> write_entry.valid && !write_entry.fence && !write_entry.addressed)
  `YSMT_ASSERT(
      ForwardSameThread,
      search_i.valid && match_o.overlap |-> entries_q[search_i.thread][match_o.entry].valid)

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_check
    for (genvar entry = 0; entry < SqEntries; entry++) begin : gen_entry
      `YSMT_ASSERT(AllocFreeEntry, alloc_i[thread][entry] |-> !entries_q[thread][entry].valid)
      `YSMT_ASSERT(CommitAllocated,
                   commit_i[thread][entry] |->
                   entries_q[thread][entry].valid && !entries_q[thread][entry].committed)
      `YSMT_ASSERT(CommitCompleted,
                   commit_i[thread][entry] && !entries_q[thread][entry].fence |->
                   entries_q[thread][entry].addressed && !entries_q[thread][entry].faulted)
      `YSMT_ASSERT(SendWaiting,
                   send_i.valid && send_i.thread == thread && send_i.entries[entry]
                   |-> entries_q[thread][entry].state == StoreWait &&
                   entries_q[thread][entry].committed && !entries_q[thread][entry].fence)
      `YSMT_ASSERT(AnswerSent,
                   answer_i.valid && answer_i.thread == thread &&
                   answer_i.entries[entry] |-> entries_q[thread][entry].state == StoreSent)
      `YSMT_ASSERT(CommittedNeverFreedUnperformed,
                   free_i[thread][entry] &&
                   entries_q[thread][entry].committed |->
                   entries_q[thread][entry].state == StorePerformed || pass_i[thread][entry] ||
                   (answer_i.valid && answer_i.thread == thread && answer_i.entries[entry] &&
                    answer_kind_i inside {CacheDone, CacheError}))
    end
  end
`endif

endmodule
