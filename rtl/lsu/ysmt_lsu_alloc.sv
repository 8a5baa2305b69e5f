// Load-store unit allocation

`include "ysmt_assert.svh"

module ysmt_lsu_alloc
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Core side
    input  lsu_dispatch_t                  dispatch_i,
    input  lsu_commit_t                    commit_i,
    input  lsu_flush_t    [NumThreads-1:0] flush_i,
    output lsu_release_t  [NumThreads-1:0] release_o,

    // Queue state
    input lq_vec_t [NumThreads-1:0]                lq_valid_i,
    input lq_vec_t [NumThreads-1:0]                lq_done_i,
    input seq_t    [NumThreads-1:0][LqEntries-1:0] lq_seq_i,
    input sq_vec_t [NumThreads-1:0]                sq_valid_i,
    input sq_vec_t [NumThreads-1:0]                sq_committed_i,
    input sq_vec_t [NumThreads-1:0]                sq_performed_i,
    input sq_vec_t [NumThreads-1:0]                sq_performing_i,
    input seq_t    [NumThreads-1:0][SqEntries-1:0] sq_seq_i,

    // Entry allocation, commit and free
    output lq_vec_t      [NumThreads-1:0] lq_alloc_o,
    output load_alloc_t  [ LqEntries-1:0] lq_alloc_data_o,
    output lq_vec_t      [NumThreads-1:0] lq_free_o,
    output sq_vec_t      [NumThreads-1:0] sq_alloc_o,
    output store_alloc_t [ SqEntries-1:0] sq_alloc_data_o,
    output sq_vec_t      [NumThreads-1:0] sq_commit_o,
    output sq_vec_t      [NumThreads-1:0] sq_free_o,
    output lq_idx_t      [NumThreads-1:0] lq_head_o,
    output sq_idx_t      [NumThreads-1:0] sq_head_o
);

  // Queue pointers per thread
  lq_idx_t [NumThreads-1:0] lq_head_q;
  lq_idx_t [NumThreads-1:0] lq_head_d;
  lq_idx_t [NumThreads-1:0] lq_tail_q;
  lq_idx_t [NumThreads-1:0] lq_tail_d;
  sq_idx_t [NumThreads-1:0] sq_head_q;
  sq_idx_t [NumThreads-1:0] sq_head_d;
  sq_idx_t [NumThreads-1:0] sq_commit_q;
  sq_idx_t [NumThreads-1:0] sq_commit_d;
  sq_idx_t [NumThreads-1:0] sq_tail_q;
  sq_idx_t [NumThreads-1:0] sq_tail_d;
  lsu_release_t [NumThreads-1:0] release_q;
  lsu_release_t [NumThreads-1:0] release_d;

  // Decode the dispatch slots, dropping slots that a flush of the same cycle kills
  logic [DispatchWidth-1:0] slot_load;
  logic [DispatchWidth-1:0] slot_store;
  lq_count_t dispatched_loads;
  sq_count_t dispatched_stores;

  always_comb begin
    dispatched_loads  = '0;
    dispatched_stores = '0;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      slot_load[slot] = dispatch_i.valid && dispatch_i.slot[slot].valid &&
          dispatch_i.slot[slot].kind == MemLoad &&
          !flush_kills(flush_i[dispatch_i.thread], dispatch_i.slot[slot].seq);
      slot_store[slot] = dispatch_i.valid && dispatch_i.slot[slot].valid &&
          dispatch_i.slot[slot].kind != MemLoad &&
          !flush_kills(flush_i[dispatch_i.thread], dispatch_i.slot[slot].seq);
      dispatched_loads = dispatched_loads + lq_count_t'(slot_load[slot]);
      dispatched_stores = dispatched_stores + sq_count_t'(slot_store[slot]);
    end
  end

  // Write the dispatched micro-ops into their entries
  always_comb begin
    lq_alloc_o = '0;
    sq_alloc_o = '0;
    lq_alloc_data_o = '0;
    sq_alloc_data_o = '0;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      if (slot_load[slot]) begin
        lq_alloc_o[dispatch_i.thread][dispatch_i.slot[slot].lq_idx[LqEntryW-1:0]] = 1'b1;
        lq_alloc_data_o[dispatch_i.slot[slot].lq_idx[LqEntryW-1:0]] = '{
            wrap: dispatch_i.slot[slot].lq_idx[LqEntryW],
            seq: dispatch_i.slot[slot].seq,
            sq_idx: dispatch_i.slot[slot].sq_idx
        };
      end
      if (slot_store[slot]) begin
        sq_alloc_o[dispatch_i.thread][dispatch_i.slot[slot].sq_idx[SqEntryW-1:0]] = 1'b1;
        sq_alloc_data_o[dispatch_i.slot[slot].sq_idx[SqEntryW-1:0]] = '{
            wrap: dispatch_i.slot[slot].sq_idx[SqEntryW],
            fence: dispatch_i.slot[slot].kind == MemFence,
            seq: dispatch_i.slot[slot].seq,
            lq_idx: dispatch_i.slot[slot].lq_idx
        };
      end
    end
  end

  // Commit, kill and release per thread
  lq_vec_t   [NumThreads-1:0] lq_commit;
  lq_vec_t   [NumThreads-1:0] lq_kill;
  sq_vec_t   [NumThreads-1:0] sq_kill;
  sq_count_t [NumThreads-1:0] sq_released;

  always_comb begin
    commit_count_t loads;
    commit_count_t stores;
    sq_vec_t released;
    sq_pick_t unperformed;
    lq_count_t lq_killed;
    sq_count_t sq_killed;
    for (int thread = 0; thread < NumThreads; thread++) begin
      loads  = '0;
      stores = '0;
      if (commit_i.valid && commit_i.thread == ThreadW'(thread)) begin
        loads  = commit_i.loads;
        stores = commit_i.stores;
      end

      // Mark the committed entries from the head and the commit pointer
      lq_killed = '0;
      for (int entry = 0; entry < LqEntries; entry++) begin
        lq_commit[thread][entry] =
            32'(lq_offset(lq_entry_t'(entry), lq_head_q[thread][LqEntryW-1:0])) < 32'(loads);
        lq_kill[thread][entry] = lq_valid_i[thread][entry] && !lq_commit[thread][entry] &&
            flush_kills(flush_i[thread], lq_seq_i[thread][entry]);
        lq_killed = lq_killed + lq_count_t'(lq_kill[thread][entry]);
      end
      sq_killed = '0;
      for (int entry = 0; entry < SqEntries; entry++) begin
        sq_commit_o[thread][entry] =
            32'(sq_offset(sq_entry_t'(entry), sq_commit_q[thread][SqEntryW-1:0])) < 32'(stores);
        sq_kill[thread][entry] = sq_valid_i[thread][entry] && !sq_committed_i[thread][entry] &&
            !sq_commit_o[thread][entry] && flush_kills(flush_i[thread], sq_seq_i[thread][entry]);
        sq_killed = sq_killed + sq_count_t'(sq_kill[thread][entry]);
      end

      // Release the stores and fences performed by the end of this cycle, in order from the head
      released = sq_valid_i[thread] & (sq_performed_i[thread] | sq_performing_i[thread]);
      unperformed = sq_first(~released, sq_head_q[thread][SqEntryW-1:0]);
      sq_released[thread] = unperformed.valid ? sq_count_t
          '(sq_offset(unperformed.entry, sq_head_q[thread][SqEntryW-1:0])) : sq_count_t'(SqEntries);
      for (int entry = 0; entry < SqEntries; entry++) begin
        sq_free_o[thread][entry] = sq_kill[thread][entry] ||
            32'(sq_offset(sq_entry_t'(entry), sq_head_q[thread][SqEntryW-1:0])) <
            32'(sq_released[thread]);
      end
      lq_free_o[thread]   = lq_commit[thread] | lq_kill[thread];

      // Move the pointers, rewinding the tails over the killed entries
      lq_head_d[thread]   = lq_head_q[thread] + LqIdxW'(loads);
      sq_head_d[thread]   = sq_head_q[thread] + SqIdxW'(sq_released[thread]);
      sq_commit_d[thread] = sq_commit_q[thread] + SqIdxW'(stores);
      lq_tail_d[thread]   = lq_tail_q[thread] - LqIdxW'(lq_killed);
      sq_tail_d[thread]   = sq_tail_q[thread] - SqIdxW'(sq_killed);
      if (dispatch_i.valid && dispatch_i.thread == ThreadW'(thread)) begin
        lq_tail_d[thread] = lq_tail_d[thread] + LqIdxW'(dispatched_loads);
        sq_tail_d[thread] = sq_tail_d[thread] + SqIdxW'(dispatched_stores);
      end

      release_d[thread] = '{loads: lq_count_t'(loads), stores: sq_released[thread]};
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_head_q   <= '0;
      lq_tail_q   <= '0;
      sq_head_q   <= '0;
      sq_commit_q <= '0;
      sq_tail_q   <= '0;
      release_q   <= '0;
    end else begin
      lq_head_q   <= lq_head_d;
      lq_tail_q   <= lq_tail_d;
      sq_head_q   <= sq_head_d;
      sq_commit_q <= sq_commit_d;
      sq_tail_q   <= sq_tail_d;
      release_q   <= release_d;
    end
  end

  assign release_o = release_q;
  assign lq_head_o = lq_head_q;
  assign sq_head_o = sq_head_q;

  // Assertions
`ifndef SYNTHESIS
  lq_idx_t expected_lq;
  sq_idx_t expected_sq;
  logic dispatch_order_ok;
  logic dispatch_free_ok;
  logic dispatch_prefix_ok;
  logic dispatch_rising_ok;

  // Check each slot against the tails and the entries it takes
  always_comb begin
    expected_lq = lq_tail_q[dispatch_i.thread];
    expected_sq = sq_tail_q[dispatch_i.thread];
    dispatch_order_ok = 1'b1;
    dispatch_free_ok = 1'b1;
    dispatch_prefix_ok = 1'b1;
    dispatch_rising_ok = 1'b1;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      if (dispatch_i.slot[slot].valid) begin
        if (dispatch_i.slot[slot].lq_idx != expected_lq ||
            dispatch_i.slot[slot].sq_idx != expected_sq) begin
          dispatch_order_ok = 1'b0;
        end
        if (dispatch_i.slot[slot].kind == MemLoad) begin
          if (lq_valid_i[dispatch_i.thread][expected_lq[LqEntryW-1:0]]) begin
            dispatch_free_ok = 1'b0;
          end
          expected_lq = expected_lq + LqIdxW'(1);
        end else begin
          if (sq_valid_i[dispatch_i.thread][expected_sq[SqEntryW-1:0]]) begin
            dispatch_free_ok = 1'b0;
          end
          expected_sq = expected_sq + SqIdxW'(1);
        end
      end
      if (slot > 0 && dispatch_i.slot[slot].valid && !dispatch_i.slot[slot-1].valid) begin
        dispatch_prefix_ok = 1'b0;
      end
      if (slot > 0 && dispatch_i.slot[slot].valid &&
          32'(seq_t'(dispatch_i.slot[slot].seq - dispatch_i.slot[slot-1].seq)) - 1 >=
          SeqHalf - 1) begin
        dispatch_rising_ok = 1'b0;
      end
    end
  end

  // Check each dispatched slot against the thread's uncommitted entries and the slots before it
  // A slot is younger than all of them, so every distance must lie between 1 and 255.
  logic dispatch_span_ok;
  logic dispatch_fence_ok;

  function automatic logic seq_within(seq_t older, seq_t younger);
    return 32'(seq_t'(younger - older)) - 1 < SeqHalf - 1;
  endfunction

  always_comb begin
    thread_t thread;
    seq_t seq;
    thread = dispatch_i.thread;
    dispatch_span_ok = 1'b1;
    dispatch_fence_ok = 1'b1;
    for (int slot = 0; slot < DispatchWidth; slot++) begin
      seq = dispatch_i.slot[slot].seq;
      if (slot_load[slot] || slot_store[slot]) begin
        for (int entry = 0; entry < LqEntries; entry++) begin
          if (lq_valid_i[thread][entry] && !lq_kill[thread][entry] && !seq_within(
                  lq_seq_i[thread][entry], seq
              )) begin
            dispatch_span_ok = 1'b0;
          end
        end
        for (int entry = 0; entry < SqEntries; entry++) begin
          if (sq_valid_i[thread][entry] && !sq_committed_i[thread][entry] &&
              !sq_kill[thread][entry] && !seq_within(
                  sq_seq_i[thread][entry], seq
              )) begin
            dispatch_span_ok = 1'b0;
          end
        end
        for (int other = 0; other < slot; other++) begin
          if ((slot_load[other] || slot_store[other]) && !seq_within(
                  dispatch_i.slot[other].seq, seq
              )) begin
            dispatch_span_ok = 1'b0;
          end
        end
      end

      // A fence commits from the cycle after its dispatch, so its entry is not committed now
      if (slot_store[slot] && dispatch_i.slot[slot].kind == MemFence &&
          sq_commit_o[thread][dispatch_i.slot[slot].sq_idx[SqEntryW-1:0]]) begin
        dispatch_fence_ok = 1'b0;
      end
    end
  end

  `YSMT_ASSERT(DispatchIntoFreeEntry, dispatch_i.valid |-> dispatch_free_ok)
  `YSMT_ASSERT(DispatchSeqSpan, dispatch_i.valid |-> dispatch_span_ok)
  `YSMT_ASSERT(FenceCommitAfterDispatch, dispatch_i.valid |-> dispatch_fence_ok)
  `YSMT_ASSERT(DispatchAtTail,
               dispatch_i.valid && !flush_i[dispatch_i.thread].valid |-> dispatch_order_ok)
  `YSMT_ASSERT(DispatchSlotsPrefix, dispatch_i.valid |-> dispatch_prefix_ok)
  `YSMT_ASSERT(DispatchSeqRising, dispatch_i.valid |-> dispatch_rising_ok)
  `YSMT_ASSERT(DispatchNotEmpty, dispatch_i.valid |-> dispatch_i.slot[0].valid)
  for (genvar slot = 0; slot < DispatchWidth; slot++) begin : gen_slot
    `YSMT_ASSERT(DispatchKnownKind,
                 dispatch_i.valid && dispatch_i.slot[slot].valid |->
                 dispatch_i.slot[slot].kind inside {MemLoad, MemStore, MemFence})
  end

  // Commit only existing entries, loads only once completed
  lq_count_t commit_lq_room;
  sq_count_t commit_sq_room;
  logic commit_loads_done;

  always_comb begin
    commit_lq_room = lq_count_t'(lq_tail_q[commit_i.thread] - lq_head_q[commit_i.thread]);
    commit_sq_room = sq_count_t'(sq_tail_q[commit_i.thread] - sq_commit_q[commit_i.thread]);
    commit_loads_done = (lq_commit[commit_i.thread] & ~lq_done_i[commit_i.thread]) == '0;
  end

  `YSMT_ASSERT(CommitLoadsExist, commit_i.valid |-> 32'(commit_i.loads) <= 32'(commit_lq_room))
  `YSMT_ASSERT(CommitStoresExist, commit_i.valid |-> 32'(commit_i.stores) <= 32'(commit_sq_room))
  `YSMT_ASSERT(CommitLoadsCompleted, commit_i.valid |-> commit_loads_done)

  // Occupancy never exceeds the credits, releases stay behind the commit pointer
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_check
    `YSMT_ASSERT(LoadCredits, 32'(lq_idx_t'(lq_tail_q[thread] - lq_head_q[thread])) <= LqEntries)
    `YSMT_ASSERT(StoreCredits, 32'(sq_idx_t'(sq_tail_q[thread] - sq_head_q[thread])) <= SqEntries)
    `YSMT_ASSERT(StoreReleaseInOrder,
                 32'(sq_idx_t'(sq_commit_q[thread] - sq_head_q[thread])) <= SqEntries)
    `YSMT_ASSERT(ReleaseOnlyCommitted,
                 (sq_free_o[thread] & ~sq_kill[thread] & ~sq_committed_i[thread]) == '0)
    `YSMT_ASSERT(KillOnlyUncommitted, (sq_kill[thread] & sq_committed_i[thread]) == '0)
  end
`endif

endmodule
