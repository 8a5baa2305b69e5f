// Allocation unit between a core that keeps its credits and abstract queues

module ysmt_lsu_alloc_formal
  import ysmt_lsu_pkg::*;
#(
    // Oldest age of an uncommitted micro-op and deepest flush boundary, in sequence numbers
    parameter int unsigned AgeMax = 127
) (
    input logic clk_i,
    input logic rst_ni,

    // Choices of the core
    input logic                                 dispatch_valid_i,
    input thread_t                              dispatch_thread_i,
    input logic        [DispatchWidth-1:0]      dispatch_slot_i,
    input mem_kind_e   [DispatchWidth-1:0]      dispatch_kind_i,
    input logic        [DispatchWidth-1:0]      dispatch_gap_i,
    input lsu_commit_t                          commit_i,
    input logic        [   NumThreads-1:0]      flush_valid_i,
    input logic        [   NumThreads-1:0]      flush_all_i,
    input logic        [   NumThreads-1:0][6:0] flush_back_i,
    // Stores performed by the end of the cycle, as the drain would report them
    input sq_vec_t     [   NumThreads-1:0]      perform_i
);

  // Core ports of the unit
  lsu_dispatch_t dispatch;
  lsu_flush_t [NumThreads-1:0] flush;
  lsu_release_t [NumThreads-1:0] release_o;

  // Abstract queues
  lq_vec_t [NumThreads-1:0] lq_valid_q;
  seq_t [NumThreads-1:0][LqEntries-1:0] lq_seq_q;
  sq_vec_t [NumThreads-1:0] sq_valid_q;
  sq_vec_t [NumThreads-1:0] sq_committed_q;
  seq_t [NumThreads-1:0][SqEntries-1:0] sq_seq_q;
  sq_vec_t [NumThreads-1:0] performed_q;

  lq_vec_t [NumThreads-1:0] lq_alloc;
  load_alloc_t [LqEntries-1:0] lq_alloc_data;
  lq_vec_t [NumThreads-1:0] lq_free;
  sq_vec_t [NumThreads-1:0] sq_alloc;
  store_alloc_t [SqEntries-1:0] sq_alloc_data;
  sq_vec_t [NumThreads-1:0] sq_commit;
  sq_vec_t [NumThreads-1:0] sq_free;
  lq_idx_t [NumThreads-1:0] lq_head;
  sq_idx_t [NumThreads-1:0] sq_head;

  ysmt_lsu_alloc u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dispatch_i     (dispatch),
      .commit_i       (commit_i),
      .flush_i        (flush),
      .release_o      (release_o),
      .lq_valid_i     (lq_valid_q),
      .lq_done_i      (lq_valid_q),
      .lq_seq_i       (lq_seq_q),
      .sq_valid_i     (sq_valid_q),
      .sq_committed_i (sq_committed_q),
      .sq_performed_i (performed_q),
      .sq_performing_i(perform_i),
      .sq_seq_i       (sq_seq_q),
      .lq_alloc_o     (lq_alloc),
      .lq_alloc_data_o(lq_alloc_data),
      .lq_free_o      (lq_free),
      .sq_alloc_o     (sq_alloc),
      .sq_alloc_data_o(sq_alloc_data),
      .sq_commit_o    (sq_commit),
      .sq_free_o      (sq_free),
      .lq_head_o      (lq_head),
      .sq_head_o      (sq_head)
  );

  ysmt_lsu_props_alloc u_props_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dispatch_i     (dispatch),
      .commit_i       (commit_i),
      .flush_i        (flush),
      .release_i      (release_o),
      .lq_valid_i     (lq_valid_q),
      .sq_valid_i     (sq_valid_q),
      .sq_performed_i (perform_i),
      .lq_alloc_i     (lq_alloc),
      .lq_free_i      (lq_free),
      .sq_alloc_i     (sq_alloc),
      .sq_commit_i    (sq_commit),
      .sq_free_i      (sq_free),
      .lq_head_i      (lq_head),
      .lq_tail_i      (u_alloc.lq_tail_q),
      .sq_head_i      (sq_head),
      .sq_commit_ptr_i(u_alloc.sq_commit_q),
      .sq_tail_i      (u_alloc.sq_tail_q)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Keep the queues from the unit's allocations, commits and frees
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_valid_q <= '0;
      lq_seq_q   <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        lq_valid_q[thread] <= (lq_valid_q[thread] & ~lq_free[thread]) | lq_alloc[thread];
        for (int entry = 0; entry < LqEntries; entry++) begin
          if (lq_alloc[thread][entry]) begin
            lq_seq_q[thread][entry] <= lq_alloc_data[entry].seq;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q <= '0;
      sq_committed_q <= '0;
      sq_seq_q <= '0;
      performed_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        sq_valid_q[thread] <= (sq_valid_q[thread] & ~sq_free[thread]) | sq_alloc[thread];
        sq_committed_q[thread] <= (sq_committed_q[thread] | sq_commit[thread]) & ~sq_free[thread];
        performed_q[thread] <= perform_i[thread] & ~sq_free[thread];
        for (int entry = 0; entry < SqEntries; entry++) begin
          if (sq_alloc[thread][entry]) begin
            sq_seq_q[thread][entry] <= sq_alloc_data[entry].seq;
          end
        end
      end
    end
  end

  // Perform only committed stores, and keep them performed until their release
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      assume ((perform_i[thread] & ~(sq_valid_q[thread] & sq_committed_q[thread])) == '0);
      assume ((performed_q[thread] & sq_valid_q[thread] & ~perform_i[thread]) == '0);
    end
  end

  // Number the micro-ops of each thread, and take credits back from the release outputs
  seq_t [NumThreads-1:0] next_q;
  seq_t [NumThreads-1:0] next_d;
  lq_idx_t [NumThreads-1:0] lq_credit_q;
  sq_idx_t [NumThreads-1:0] sq_credit_q;
  int unsigned dispatch_loads;
  int unsigned dispatch_stores;

  always_comb begin
    seq_t seq;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    seq = next_q[dispatch_thread_i] - seq_t'(1);
    lq_idx = u_props_alloc.lq_tail_q[dispatch_thread_i];
    sq_idx = u_props_alloc.sq_tail_q[dispatch_thread_i];
    dispatch_loads = '0;
    dispatch_stores = '0;
    dispatch = '0;
    dispatch.valid = dispatch_valid_i;
    dispatch.thread = dispatch_thread_i;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      seq = seq + seq_t'(1) + seq_t'(dispatch_gap_i[slot]);
      dispatch.slot[slot] = '{
          valid: dispatch_slot_i[slot],
          kind: dispatch_kind_i[slot],
          seq: seq,
          lq_idx: lq_idx,
          sq_idx: sq_idx
      };
      if (dispatch_slot_i[slot] && dispatch_kind_i[slot] == MemLoad) begin
        lq_idx = lq_idx + LqIdxW'(1);
        dispatch_loads = dispatch_loads + 1;
      end else if (dispatch_slot_i[slot]) begin
        sq_idx = sq_idx + SqIdxW'(1);
        dispatch_stores = dispatch_stores + 1;
      end
    end

  end

  // Count from the last slot dispatched, or from the boundary of a flush
  seq_t [NumThreads-1:0] dispatched_next;

  always_comb begin
    dispatched_next = next_q;
    if (dispatch_valid_i) begin
      for (int slot = 0; slot < DispatchWidth; slot++) begin
        if (dispatch_slot_i[slot]) begin
          dispatched_next[dispatch_thread_i] = dispatch.slot[slot].seq + seq_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      flush[thread] = '{
          valid: flush_valid_i[thread],
          all: flush_all_i[thread],
          boundary: dispatched_next[thread] - seq_t'(flush_back_i[thread])
      };
      next_d[thread] = flush_valid_i[thread] && !flush_all_i[thread] ? flush[thread].boundary :
          dispatched_next[thread];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      lq_credit_q <= '0;
      sq_credit_q <= '0;
    end else begin
      next_q <= next_d;
      for (int thread = 0; thread < NumThreads; thread++) begin
        lq_credit_q[thread] <= lq_credit_q[thread] + LqIdxW'(release_o[thread].loads);
        sq_credit_q[thread] <= sq_credit_q[thread] + SqIdxW'(release_o[thread].stores);
      end
    end
  end

  // Dispatch within the credits, in slots that are a prefix
  always_comb begin
    assume (!dispatch_valid_i || dispatch_slot_i[0]);
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      assume (dispatch_kind_i[slot] inside {MemLoad, MemStore, MemFence});
      if (slot > 0) begin
        assume (!dispatch_slot_i[slot] || dispatch_slot_i[slot-1]);
      end
    end
    if (dispatch_valid_i) begin
      assume (32'(lq_idx_t'(u_props_alloc.lq_tail_q[dispatch_thread_i] -
                            lq_credit_q[dispatch_thread_i])) + dispatch_loads <= LqEntries);
      assume (32'(sq_idx_t'(u_props_alloc.sq_tail_q[dispatch_thread_i] -
                            sq_credit_q[dispatch_thread_i])) + dispatch_stores <= SqEntries);
    end
  end

  // Keep every uncommitted micro-op and every flush boundary within AgeMax of the next number
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      assume (32'(flush_back_i[thread]) <= AgeMax);
      for (int entry = 0; entry < LqEntries; entry++) begin
        if (lq_valid_q[thread][entry]) begin
          assume (32'(seq_t'(next_d[thread] - lq_seq_q[thread][entry])) <= AgeMax ||
                  (flush_valid_i[thread] && (flush_all_i[thread] ||
                   flush_kills(flush[thread], lq_seq_q[thread][entry]))));
        end
      end
      for (int entry = 0; entry < SqEntries; entry++) begin
        if (sq_valid_q[thread][entry] && !sq_committed_q[thread][entry] &&
            !sq_commit[thread][entry]) begin
          assume (32'(seq_t'(next_d[thread] - sq_seq_q[thread][entry])) <= AgeMax ||
                  (flush_valid_i[thread] && (flush_all_i[thread] ||
                   flush_kills(flush[thread], sq_seq_q[thread][entry]))));
        end
      end
    end
  end

  // Commit only dispatched micro-ops, older than the boundary of a flush of the same cycle
  always_comb begin
    thread_t thread;
    thread = commit_i.thread;
    if (commit_i.valid) begin
      assume (32'(commit_i.loads) <= 32'(lq_idx_t'(u_props_alloc.lq_tail_q[thread] -
                                                    u_props_alloc.lq_head_q[thread])));
      assume (32'(commit_i.stores) <= 32'(sq_idx_t'(u_props_alloc.sq_tail_q[thread] -
                                                     u_props_alloc.sq_commit_q[thread])));
      if (flush_valid_i[thread] && !flush_all_i[thread]) begin
        for (int entry = 0; entry < LqEntries; entry++) begin
          if (u_props_alloc.lq_commit[thread][entry]) begin
            assume (!flush_kills(flush[thread], lq_seq_q[thread][entry]));
          end
        end
        for (int entry = 0; entry < SqEntries; entry++) begin
          if (sq_commit[thread][entry]) begin
            assume (!flush_kills(flush[thread], sq_seq_q[thread][entry]));
          end
        end
      end
    end
  end

  // Strengthen the induction with the invariants of the queues and the numbering
  logic invariants_ok;

  always_comb begin
    seq_t age;
    seq_t older_age;
    logic older_seen;
    lq_entry_t lq_entry;
    sq_entry_t sq_entry;
    invariants_ok = 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      invariants_ok = invariants_ok &&
          32'(lq_idx_t'(u_props_alloc.lq_tail_q[thread] - u_props_alloc.lq_head_q[thread])) <=
          LqEntries &&
          32'(sq_idx_t'(u_props_alloc.sq_tail_q[thread] - u_props_alloc.sq_head_q[thread])) <=
          SqEntries &&
          32'(sq_idx_t'(u_props_alloc.sq_commit_q[thread] - u_props_alloc.sq_head_q[thread])) <=
          32'(sq_idx_t'(u_props_alloc.sq_tail_q[thread] - u_props_alloc.sq_head_q[thread])) &&
          lq_idx_t'(lq_credit_q[thread] + LqIdxW'(u_props_alloc.lq_release_q[thread])) ==
          u_props_alloc.lq_head_q[thread] &&
          sq_idx_t'(sq_credit_q[thread] + SqIdxW'(u_props_alloc.sq_release_q[thread])) ==
          u_props_alloc.sq_head_q[thread] &&
          32'(u_props_alloc.lq_release_q[thread]) <= CommitWidth &&
          (performed_q[thread] & ~(sq_valid_q[thread] & sq_committed_q[thread])) == '0 &&
          sq_committed_q[thread] == u_props_alloc.sq_committed_q[thread];

      // Entries between head and tail are valid, committed stores first
      for (int position = 0; position < LqEntries; position++) begin
        lq_entry = u_props_alloc.lq_head_q[thread][LqEntryW-1:0] + lq_entry_t'(position);
        invariants_ok = invariants_ok && u_props_alloc.lq_valid_q[thread][lq_entry] ==
            (32'(position) < 32'(lq_idx_t'(u_props_alloc.lq_tail_q[thread] -
                                           u_props_alloc.lq_head_q[thread])));
      end
      for (int position = 0; position < SqEntries; position++) begin
        sq_entry = u_props_alloc.sq_head_q[thread][SqEntryW-1:0] + sq_entry_t'(position);
        invariants_ok = invariants_ok && u_props_alloc.sq_valid_q[thread][sq_entry] ==
            (32'(position) < 32'(sq_idx_t'(u_props_alloc.sq_tail_q[thread] -
                                           u_props_alloc.sq_head_q[thread]))) &&
            u_props_alloc.sq_committed_q[thread][sq_entry] ==
            (32'(position) < 32'(sq_idx_t'(u_props_alloc.sq_commit_q[thread] -
                                           u_props_alloc.sq_head_q[thread])));
      end

      // Uncommitted micro-ops are numbered in program order within AgeMax
      older_seen = 1'b0;
      older_age  = '0;
      for (int position = 0; position < LqEntries; position++) begin
        lq_entry = u_props_alloc.lq_head_q[thread][LqEntryW-1:0] + lq_entry_t'(position);
        age = next_q[thread] - u_props_alloc.lq_seq_q[thread][lq_entry];
        if (u_props_alloc.lq_valid_q[thread][lq_entry]) begin
          invariants_ok = invariants_ok && age != '0 && 32'(age) <= AgeMax &&
              (!older_seen || age < older_age) &&
              lq_seq_q[thread][lq_entry] == u_props_alloc.lq_seq_q[thread][lq_entry];
          older_seen = 1'b1;
          older_age = age;
        end
      end
      older_seen = 1'b0;
      older_age  = '0;
      for (int position = 0; position < SqEntries; position++) begin
        sq_entry = u_props_alloc.sq_head_q[thread][SqEntryW-1:0] + sq_entry_t'(position);
        age = next_q[thread] - u_props_alloc.sq_seq_q[thread][sq_entry];
        if (u_props_alloc.sq_valid_q[thread][sq_entry]) begin
          invariants_ok = invariants_ok &&
              sq_seq_q[thread][sq_entry] == u_props_alloc.sq_seq_q[thread][sq_entry];
        end
        if (u_props_alloc.sq_valid_q[thread][sq_entry] &&
            !u_props_alloc.sq_committed_q[thread][sq_entry]) begin
          invariants_ok = invariants_ok && age != '0 && 32'(age) <= AgeMax &&
              (!older_seen || age < older_age);
          older_seen = 1'b1;
          older_age = age;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (invariants_ok);
    end
  end

  // Reach a flush that kills loads and stores, a store release after the index wrap and a commit
  // in the cycle of a flush
  logic [NumThreads-1:0] wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (u_alloc.sq_head_q[thread][SqEntryW]) begin
          wrapped_q[thread] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover ((lq_free[0] & ~u_props_alloc.lq_commit[0]) != '0 && u_props_alloc.sq_kill[0] != '0);
      cover (wrapped_q[1] && release_o[1].stores != '0);
      cover (commit_i.valid && flush_valid_i[commit_i.thread] &&
             !flush_all_i[commit_i.thread] && commit_i.loads != '0 &&
             u_props_alloc.lq_kill[commit_i.thread] != '0);
      cover (dispatch_valid_i && flush_valid_i[dispatch_thread_i] && dispatch_slot_i[1] &&
             u_props_alloc.lq_alloc[dispatch_thread_i] != '0 && lq_free[dispatch_thread_i] != '0);
    end
  end

endmodule
