// Drain under any store queue state that the queue can hold

module ysmt_lsu_drain_formal
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input store_entry_t  [NumThreads-1:0][SqEntries-1:0] entries_i,
    input sq_vec_t       [NumThreads-1:0][SqEntries-1:0] same_word_i,
    input sq_vec_t       [NumThreads-1:0][SqEntries-1:0] older_i,
    input sq_idx_t       [NumThreads-1:0]                head_i,
    input cache_answer_e                                 answer_i
);

  store_group_t send;
  store_group_t answer;
  cache_answer_e answer_kind;
  sq_vec_t [NumThreads-1:0] pass;
  sq_vec_t [NumThreads-1:0] performed;
  dc_write_req_t dc_write;
  dc_write_resp_t dc_write_resp;
  thread_mask_t write_error;

  assign dc_write_resp = '{valid: u_drain.answer_q.valid, answer: answer_i};

  ysmt_lsu_drain u_drain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entries_i    (entries_i),
      .same_word_i  (same_word_i),
      .older_i      (older_i),
      .send_o       (send),
      .answer_o     (answer),
      .answer_kind_o(answer_kind),
      .pass_o       (pass),
      .performed_o  (performed),
      .dc_write_o   (dc_write),
      .dc_write_i   (dc_write_resp),
      .write_error_o(write_error)
  );

  ysmt_lsu_props_drain u_props_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entries_i      (entries_i),
      .head_i         (head_i),
      .same_word_i    (same_word_i),
      .older_i        (older_i),
      .send_i         (send),
      .answer_i       (answer),
      .pass_i         (pass),
      .performed_i    (performed),
      .dc_write_i     (dc_write),
      .dc_write_resp_i(dc_write_resp),
      .write_error_i  (write_error)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Keep the queue state to what the queues hold: valid entries from the head with the committed
  // ones first, committed stores complete, stores sent only once committed, freed entries cleared
  always_comb begin
    sq_entry_t entry;
    logic valid_before;
    logic committed_before;
    for (int thread = 0; thread < NumThreads; thread++) begin
      valid_before = 1'b1;
      committed_before = 1'b1;
      for (int position = 0; position < SqEntries; position++) begin
        entry = head_i[thread][SqEntryW-1:0] + sq_entry_t'(position);
        assume (valid_before || !entries_i[thread][entry].valid);
        assume (committed_before || !entries_i[thread][entry].committed);
        valid_before = entries_i[thread][entry].valid;
        committed_before = entries_i[thread][entry].committed;
        if (!entries_i[thread][entry].valid) begin
          assume (!entries_i[thread][entry].committed && !entries_i[thread][entry].addressed &&
                  entries_i[thread][entry].state == StoreWait);
        end
        if (entries_i[thread][entry].committed && !entries_i[thread][entry].fence) begin
          assume (entries_i[thread][entry].addressed && !entries_i[thread][entry].faulted);
        end
        if (entries_i[thread][entry].fence) begin
          assume (!entries_i[thread][entry].addressed);
        end
        if (entries_i[thread][entry].state != StoreWait) begin
          assume (entries_i[thread][entry].committed);
        end
        if (entries_i[thread][entry].state inside {StoreSent, StoreMiss, StoreBusy}) begin
          assume (!entries_i[thread][entry].fence);
        end
      end
    end
  end

  // Keep the states of the stores to one word in program order and the age and same-word matrices
  // right, as the checker asserts them, and the stores of the last write sent
  always_comb begin
    if (rst_ni) begin
      assume (u_props_drain.queue_state_ok);
      for (int entry = 0; entry < SqEntries; entry++) begin
        if (answer.valid && answer.entries[entry]) begin
          assume (entries_i[answer.thread][entry].valid && !entries_i[answer.thread][entry].fence &&
                  entries_i[answer.thread][entry].state == StoreSent);
        end
      end
    end
  end

  // Keep the answers and entry states to their encodings, and the words to four
  always_comb begin
    assume (answer_i inside {CacheDone, CacheMiss, CacheBusy, CacheConflict, CacheError});
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int entry = 0; entry < SqEntries; entry++) begin
        assume (entries_i[thread][entry].state inside
                {StoreWait, StoreSent, StoreMiss, StoreBusy, StorePerformed});
        assume (entries_i[thread][entry].word[WordAddrW-1:2] == '0);
      end
    end
  end

  // Tie the wait counts to the round pointer, which the induction cannot find alone
  always_comb begin
    if (rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        assert (32'(u_props_drain.waited_q[thread]) +
                32'(thread_t'(ThreadW'(thread) - u_drain.round_q)) < NumThreads);
      end
      assert (u_props_drain.error_q == write_error);
    end
  end

  // Reach an error answer, a merged write, a fence pass and a thread served after a wait
  always_comb begin
    if (rst_ni) begin
      cover (answer.valid && answer_i == CacheError);
      cover (send.valid && (send.entries & (send.entries - 1'b1)) != '0);
      cover (pass != '0 && send.valid);
      cover (u_props_drain.waited_q[0] == thread_t'(NumThreads - 1) && send.valid &&
             send.thread == 0);
    end
  end

endmodule
