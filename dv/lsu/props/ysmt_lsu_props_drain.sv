// Drain order and progress check

module ysmt_lsu_props_drain
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Store queue state
    input store_entry_t [NumThreads-1:0][SqEntries-1:0] entries_i,
    input sq_idx_t      [NumThreads-1:0]                head_i,
    input sq_vec_t      [NumThreads-1:0][SqEntries-1:0] same_word_i,
    input sq_vec_t      [NumThreads-1:0][SqEntries-1:0] older_i,

    // Writes, answers and their effect on the entries
    input store_group_t                    send_i,
    input store_group_t                    answer_i,
    input sq_vec_t        [NumThreads-1:0] pass_i,
    input sq_vec_t        [NumThreads-1:0] performed_i,
    input dc_write_req_t                   dc_write_i,
    input dc_write_resp_t                  dc_write_resp_i,
    input thread_mask_t                    write_error_i
);

  // Classify the entries by the rules of the drain
  sq_vec_t [NumThreads-1:0] ready;
  sq_pick_t [NumThreads-1:0] oldest;
  sq_vec_t [NumThreads-1:0] mergeable;
  thread_mask_t thread_ready;
  logic [NumThreads-1:0] group_ok;
  logic [NumThreads-1:0] pass_ok;
  logic [NumThreads-1:0] word_order_ok;
  logic [NumThreads-1:0] age_ok;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
    sq_entry_t head;
    sq_entry_t [SqEntries-1:0] position;
    sq_vec_t unperformed;
    sq_vec_t open_fence;
    sq_vec_t waiting;

    assign head = head_i[thread][SqEntryW-1:0];

    always_comb begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        position[entry] = sq_entry_t'(entry) - head;
        unperformed[entry] = entries_i[thread][entry].valid && !entries_i[thread][entry].fence &&
            entries_i[thread][entry].addressed && !entries_i[thread][entry].faulted &&
            entries_i[thread][entry].state != StorePerformed;
        open_fence[entry] = entries_i[thread][entry].valid && entries_i[thread][entry].fence &&
            entries_i[thread][entry].state != StorePerformed;
        waiting[entry] = entries_i[thread][entry].valid && entries_i[thread][entry].committed &&
            !entries_i[thread][entry].fence && !entries_i[thread][entry].faulted &&
            entries_i[thread][entry].state == StoreWait;
      end
    end

    // Ready: waiting, behind no open fence and no unperformed store to its word
    always_comb begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        ready[thread][entry] = waiting[entry];
        for (int other = 0; other < SqEntries; other++) begin
          if (position[other] < position[entry] && (open_fence[other] || (unperformed[other] &&
              entries_i[thread][other].word == entries_i[thread][entry].word))) begin
            ready[thread][entry] = 1'b0;
          end
        end
      end
      oldest[thread] = sq_first(ready[thread], head);
      thread_ready[thread] = oldest[thread].valid;
    end

    // Merge: the run of waiting stores to the word of the oldest ready one that follows it
    always_comb begin
      sq_vec_t run;
      for (int entry = 0; entry < SqEntries; entry++) begin
        run[entry] = waiting[entry] &&
            entries_i[thread][entry].word == entries_i[thread][oldest[thread].entry].word;
      end
      for (int entry = 0; entry < SqEntries; entry++) begin
        mergeable[thread][entry] = run[entry] && position[entry] >= position[oldest[thread].entry];
        for (int other = 0; other < SqEntries; other++) begin
          if (entries_i[thread][other].valid && !run[other] &&
              position[other] > position[oldest[thread].entry] &&
              position[other] < position[entry]) begin
            mergeable[thread][entry] = 1'b0;
          end
        end
      end
    end

    // Expect the age matrix to give program order between valid entries, and the same-word
    // matrix to pair the valid addressed stores to one word
    always_comb begin
      age_ok[thread] = 1'b1;
      for (int entry = 0; entry < SqEntries; entry++) begin
        for (int other = 0; other < SqEntries; other++) begin
          if (entries_i[thread][entry].valid && entries_i[thread][other].valid &&
              older_i[thread][entry][other] != (position[other] < position[entry])) begin
            age_ok[thread] = 1'b0;
          end
          if (entries_i[thread][entry].valid && entries_i[thread][other].valid &&
              same_word_i[thread][entry][other] != (entry != other &&
              entries_i[thread][entry].addressed && !entries_i[thread][entry].faulted &&
              entries_i[thread][other].addressed && !entries_i[thread][other].faulted &&
              entries_i[thread][entry].word == entries_i[thread][other].word)) begin
            age_ok[thread] = 1'b0;
          end
        end
      end
    end

    // Send exactly the merge group, with no unperformed store to the word left behind it
    always_comb begin
      group_ok[thread] = 1'b1;
      if (send_i.valid && send_i.thread == ThreadW'(thread)) begin
        group_ok[thread] = oldest[thread].valid && send_i.entries == mergeable[thread];
        for (int entry = 0; entry < SqEntries; entry++) begin
          for (int other = 0; other < SqEntries; other++) begin
            if (send_i.entries[entry] && !send_i.entries[other] && unperformed[other] &&
                entries_i[thread][other].word == entries_i[thread][entry].word &&
                position[other] < position[entry]) begin
              group_ok[thread] = 1'b0;
            end
          end
        end
      end
    end

    // Hold a later store to the word unsent while an earlier one is unperformed, unless the two
    // went out in one write
    always_comb begin
      word_order_ok[thread] = 1'b1;
      for (int entry = 0; entry < SqEntries; entry++) begin
        for (int other = 0; other < SqEntries; other++) begin
          if (unperformed[other] && unperformed[entry] &&
              entries_i[thread][other].word == entries_i[thread][entry].word &&
              position[other] < position[entry] && entries_i[thread][entry].state != StoreWait &&
              entries_i[thread][entry].state != entries_i[thread][other].state) begin
            word_order_ok[thread] = 1'b0;
          end
          if (unperformed[other] && entries_i[thread][entry].valid &&
              !entries_i[thread][entry].fence && entries_i[thread][entry].addressed &&
              !entries_i[thread][entry].faulted &&
              entries_i[thread][entry].state == StorePerformed &&
              entries_i[thread][other].word == entries_i[thread][entry].word &&
              position[other] < position[entry]) begin
            word_order_ok[thread] = 1'b0;
          end
        end
      end
    end

    // Pass every committed fence exactly when every older store is performed
    always_comb begin
      sq_vec_t passing;
      for (int entry = 0; entry < SqEntries; entry++) begin
        passing[entry] = open_fence[entry] && entries_i[thread][entry].committed;
        for (int other = 0; other < SqEntries; other++) begin
          if (entries_i[thread][other].valid && !entries_i[thread][other].fence &&
              entries_i[thread][other].state != StorePerformed &&
              position[other] < position[entry]) begin
            passing[entry] = 1'b0;
          end
        end
      end
      pass_ok[thread] = pass_i[thread] == passing;
    end
  end

  // Expect the write's word, mask and data from the group, youngest byte first
  logic content_ok;

  always_comb begin
    logic seen;
    content_ok = 1'b1;
    if (send_i.valid) begin
      content_ok = dc_write_i.thread == send_i.thread &&
          dc_write_i.word == entries_i[send_i.thread][oldest[send_i.thread].entry].word;
      for (int lane = 0; lane < WordBytes; lane++) begin
        seen = 1'b0;
        for (int offset = SqEntries - 1; offset >= 0; offset--) begin
          sq_entry_t entry;
          entry = head_i[send_i.thread][SqEntryW-1:0] + sq_entry_t'(offset);
          if (send_i.entries[entry] && entries_i[send_i.thread][entry].mask[lane] && !seen) begin
            seen = 1'b1;
            content_ok = content_ok &&
                dc_write_i.data[8*lane+:8] == entries_i[send_i.thread][entry].data[8*lane+:8];
          end
        end
        content_ok = content_ok && dc_write_i.mask[lane] == seen &&
            (seen || dc_write_i.data[8*lane+:8] == '0);
      end
    end
  end

  // Count the cycles each thread waits with a ready store
  logic [$clog2(NumThreads+1)-1:0] waited_q[NumThreads];
  thread_mask_t error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        waited_q[thread] <= '0;
      end
      error_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (thread_ready[thread] && !(send_i.valid && send_i.thread == ThreadW'(thread))) begin
          waited_q[thread] <= waited_q[thread] + 1'b1;
        end else begin
          waited_q[thread] <= '0;
        end
        error_q[thread] <= answer_i.valid && answer_i.thread == ThreadW'(thread) &&
            dc_write_resp_i.answer == CacheError;
      end
    end
  end

  logic served;
  logic sent_ready;
  logic answered_ok;
  logic fair;

  assign served = dc_write_i.valid == (thread_ready != '0) && send_i.valid == dc_write_i.valid;
  logic queue_state_ok;

  assign sent_ready = group_ok == '1 && content_ok && pass_ok == '1;
  assign queue_state_ok = word_order_ok == '1 && age_ok == '1;

  // Performed on Done and Error only, and an error pulses the thread's output a cycle later
  always_comb begin
    answered_ok = write_error_i == error_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (answer_i.valid && answer_i.thread == ThreadW'(thread)) begin
        answered_ok = answered_ok && (performed_i[thread] & answer_i.entries) ==
            (dc_write_resp_i.answer inside {CacheDone, CacheError} ? answer_i.entries : '0);
      end
      answered_ok = answered_ok && (performed_i[thread] & ~pass_i[thread] &
          ~(answer_i.valid && answer_i.thread == ThreadW'(thread) ? answer_i.entries : '0)) == '0;
    end
    fair = 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      fair = fair && 32'(waited_q[thread]) < NumThreads;
    end
  end

`ifdef YSMT_FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (served);
      assert (sent_ready);
      assert (queue_state_ok);
      assert (answered_ok);
      assert (fair);
    end
  end
`else
  DrainWhenReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) served)
  else $error("[%0t] write %b with ready threads %b", $time, dc_write_i.valid, thread_ready);

  DrainInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_ready)
  else
    $error(
        "[%0t] write of thread %0d entries %b breaks the drain order or merge, pass %b",
        $time,
        send_i.thread,
        send_i.entries,
        pass_i
    );

  StoreQueueState :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_state_ok)
  else
    $error(
        "[%0t] store states out of word order %b, or age or same-word matrix wrong %b",
        $time,
        word_order_ok,
        age_ok
    );

  DrainAnswer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answered_ok)
  else
    $error(
        "[%0t] answer %0d of entries %b gives performed %b",
        $time,
        dc_write_resp_i.answer,
        answer_i.entries,
        performed_i
    );

  DrainRoundRobin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fair)
  else $error("[%0t] a thread with a ready store waited %0d cycles", $time, NumThreads);
`endif

endmodule
