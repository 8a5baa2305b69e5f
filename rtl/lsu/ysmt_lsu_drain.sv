// Load-store unit drain of committed stores

`include "ysmt_assert.svh"

module ysmt_lsu_drain
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Store queue state
    input store_entry_t [NumThreads-1:0][SqEntries-1:0] entries_i,
    input sq_vec_t      [NumThreads-1:0][SqEntries-1:0] same_word_i,
    input sq_vec_t      [NumThreads-1:0][SqEntries-1:0] older_i,

    // Store queue updates
    output store_group_t                   send_o,
    output store_group_t                   answer_o,
    output cache_answer_e                  answer_kind_o,
    output sq_vec_t       [NumThreads-1:0] pass_o,
    output sq_vec_t       [NumThreads-1:0] performed_o,

    // Data cache and core
    output dc_write_req_t  dc_write_o,
    input  dc_write_resp_t dc_write_i,
    output thread_mask_t   write_error_o
);

  store_group_t answer_q;
  thread_mask_t write_error_q;
  thread_mask_t write_error_d;
  thread_t round_q;
  thread_t round_d;

  // Choose each thread's oldest ready store and the stores merged into its write
  // Age comes from the store queue's age matrix (older_i[t][e][j]: entry j is older than entry
  // e), so every pick below is an AND-OR of flops and no pointer arithmetic lies on the path to
  // the cache write.
  sq_vec_t [NumThreads-1:0] group;
  byte_mask_t [NumThreads-1:0] group_mask;
  xlen_t [NumThreads-1:0] group_data;
  word_addr_t [NumThreads-1:0] group_word;
  thread_mask_t ready;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
    sq_vec_t unperformed;
    sq_vec_t waiting;
    sq_vec_t unpassed;
    sq_vec_t pending;
    sq_vec_t blocked;
    sq_vec_t behind_fence;
    sq_vec_t candidate;
    sq_vec_t oldest;
    sq_vec_t same_word;
    sq_vec_t younger;
    sq_vec_t breaker;
    sq_vec_t merge;
    sq_vec_t pending_store;

    // Classify the entries
    always_comb begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        pending[entry] = entries_i[thread][entry].valid &&
            entries_i[thread][entry].state != StorePerformed;
        unperformed[entry] = pending[entry] && !entries_i[thread][entry].fence &&
            entries_i[thread][entry].addressed;
        unpassed[entry] = pending[entry] && entries_i[thread][entry].fence;
        pending_store[entry] = pending[entry] && !entries_i[thread][entry].fence;
        waiting[entry] = entries_i[thread][entry].valid && entries_i[thread][entry].committed &&
            !entries_i[thread][entry].fence && !entries_i[thread][entry].faulted &&
            entries_i[thread][entry].state == StoreWait;
      end
    end

    // Hold a store behind an older unpassed fence or an older unperformed store to its word
    always_comb begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        behind_fence[entry] = (unpassed & older_i[thread][entry]) != '0;
        blocked[entry] = (same_word_i[thread][entry] & unperformed & older_i[thread][entry]) != '0;
      end
      candidate = waiting & ~blocked & ~behind_fence;
    end

    // Pick the oldest candidate, one-hot
    always_comb begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        oldest[entry] = candidate[entry] && (candidate & older_i[thread][entry]) == '0;
      end
    end

    // Merge the contiguous run of committed stores to the same word after the oldest
    // Any other entry (a fence, another word, an uncommitted store) ends the run.
    always_comb begin
      same_word = '0;
      younger = '0;
      group_word[thread] = '0;
      for (int entry = 0; entry < SqEntries; entry++) begin
        if (oldest[entry]) begin
          same_word = same_word | same_word_i[thread][entry];
          group_word[thread] = group_word[thread] | entries_i[thread][entry].word;
        end
        for (int other = 0; other < SqEntries; other++) begin
          if (oldest[other] && older_i[thread][entry][other]) begin
            younger[entry] = 1'b1;
          end
        end
      end
      for (int entry = 0; entry < SqEntries; entry++) begin
        breaker[entry] = entries_i[thread][entry].valid && younger[entry] &&
            !(waiting[entry] && same_word[entry]);
      end
      for (int entry = 0; entry < SqEntries; entry++) begin
        merge[entry] = waiting[entry] && same_word[entry] && younger[entry] &&
            (breaker & older_i[thread][entry]) == '0;
      end
      group[thread] = merge | oldest;
    end

    // Take each byte from the youngest store of the group that writes it
    always_comb begin
      sq_vec_t writes;
      logic youngest;
      group_mask[thread] = '0;
      group_data[thread] = '0;
      for (int lane = 0; lane < WordBytes; lane++) begin
        for (int entry = 0; entry < SqEntries; entry++) begin
          writes[entry] = group[thread][entry] && entries_i[thread][entry].mask[lane];
        end
        for (int entry = 0; entry < SqEntries; entry++) begin
          youngest = writes[entry];
          for (int other = 0; other < SqEntries; other++) begin
            if (writes[other] && older_i[thread][other][entry]) begin
              youngest = 1'b0;
            end
          end
          if (youngest) begin
            group_mask[thread][lane] = 1'b1;
            group_data[thread][8*lane+:8] = group_data[thread][8*lane+:8] |
                entries_i[thread][entry].data[8*lane+:8];
          end
        end
      end
    end

    assign ready[thread] = candidate != '0;

    // Pass every committed fence whose older stores are all performed
    // Fences with no store between them pass in the same cycle.
    always_comb begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        pass_o[thread][entry] = unpassed[entry] && entries_i[thread][entry].committed &&
            (pending_store & older_i[thread][entry]) == '0;
      end
    end

`ifndef SYNTHESIS
    // Check that no older unperformed store to the word stays behind the write
    logic order_ok;

    always_comb begin
      order_ok = 1'b1;
      for (int entry = 0; entry < SqEntries; entry++) begin
        for (int other = 0; other < SqEntries; other++) begin
          if (group[thread][entry] && !group[thread][other] && unperformed[other] &&
              same_word_i[thread][entry][other] && older_i[thread][entry][other]) begin
            order_ok = 1'b0;
          end
        end
      end
    end

    `YSMT_ASSERT(StoreWordOrder, send_o.valid && send_o.thread == thread |-> order_ok)
    `YSMT_ASSERT(StorePastFence,
                 send_o.valid && send_o.thread == thread |-> (behind_fence & send_o.entries) == '0)
    `YSMT_ASSERT(OneOldest, $onehot0(oldest))
`endif
  end

  // Serve the threads in round-robin order
  thread_t chosen;
  logic chosen_valid;

  always_comb begin
    thread_t thread;
    chosen = round_q;
    chosen_valid = 1'b0;
    for (int step = NumThreads - 1; step >= 0; step--) begin
      thread = round_q + ThreadW'(step);
      if (ready[thread]) begin
        chosen = thread;
        chosen_valid = 1'b1;
      end
    end
    round_d = chosen_valid ? chosen + ThreadW'(1) : round_q;
  end

  // Present the write in the cycle its stores are ready
  always_comb begin
    dc_write_o = '{
        valid: chosen_valid,
        thread: chosen,
        word: group_word[chosen],
        mask: group_mask[chosen],
        data: group_data[chosen]
    };
    send_o = '{valid: chosen_valid, thread: chosen, entries: group[chosen]};
  end

  // Apply the cache answer to the stores of the write of the previous cycle
  assign answer_o = answer_q;
  assign answer_kind_o = dc_write_i.answer;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      performed_o[thread]   = pass_o[thread];
      write_error_d[thread] = 1'b0;
      if (answer_q.valid && answer_q.thread == ThreadW'(thread)) begin
        if (dc_write_i.answer == CacheDone || dc_write_i.answer == CacheError) begin
          performed_o[thread] = performed_o[thread] | answer_q.entries;
        end
        write_error_d[thread] = dc_write_i.answer == CacheError;
      end
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= '0;
      write_error_q <= '0;
      round_q <= '0;
    end else begin
      answer_q <= send_o;
      write_error_q <= write_error_d;
      round_q <= round_d;
    end
  end

  assign write_error_o = write_error_q;

  // Assertions
`ifndef SYNTHESIS
  `YSMT_ASSERT(WriteAnswerOnce, dc_write_i.valid == answer_q.valid)
  `YSMT_ASSERT(WriteAnswerKnown, dc_write_i.valid |-> dc_write_i.answer <= CacheError)
  `YSMT_ASSERT(WriteWholeMask, dc_write_o.valid |-> dc_write_o.mask != '0)
  `YSMT_ASSERT(WriteGroupNonEmpty, send_o.valid |-> send_o.entries != '0)
`endif

endmodule
