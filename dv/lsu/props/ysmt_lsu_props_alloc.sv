// Allocation and release check

module ysmt_lsu_props_alloc
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core side of the allocation unit
    input lsu_dispatch_t                  dispatch_i,
    input lsu_commit_t                    commit_i,
    input lsu_flush_t    [NumThreads-1:0] flush_i,
    input lsu_release_t  [NumThreads-1:0] release_i,

    // Queue state seen by the allocation unit
    input lq_vec_t [NumThreads-1:0] lq_valid_i,
    input sq_vec_t [NumThreads-1:0] sq_valid_i,
    input sq_vec_t [NumThreads-1:0] sq_performed_i,

    // Entries allocated, committed and freed, and the pointers of the unit
    input lq_vec_t [NumThreads-1:0] lq_alloc_i,
    input lq_vec_t [NumThreads-1:0] lq_free_i,
    input sq_vec_t [NumThreads-1:0] sq_alloc_i,
    input sq_vec_t [NumThreads-1:0] sq_commit_i,
    input sq_vec_t [NumThreads-1:0] sq_free_i,
    input lq_idx_t [NumThreads-1:0] lq_head_i,
    input lq_idx_t [NumThreads-1:0] lq_tail_i,
    input sq_idx_t [NumThreads-1:0] sq_head_i,
    input sq_idx_t [NumThreads-1:0] sq_commit_ptr_i,
    input sq_idx_t [NumThreads-1:0] sq_tail_i
);

  // Expected entries and pointers, kept from the ports alone
  lq_vec_t   [NumThreads-1:0]                lq_valid_q;
  lq_vec_t   [NumThreads-1:0]                lq_valid_d;
  seq_t      [NumThreads-1:0][LqEntries-1:0] lq_seq_q;
  seq_t      [NumThreads-1:0][LqEntries-1:0] lq_seq_d;
  lq_idx_t   [NumThreads-1:0]                lq_head_q;
  lq_idx_t   [NumThreads-1:0]                lq_head_d;
  lq_idx_t   [NumThreads-1:0]                lq_tail_q;
  lq_idx_t   [NumThreads-1:0]                lq_tail_d;
  lq_count_t [NumThreads-1:0]                lq_release_q;
  lq_count_t [NumThreads-1:0]                lq_release_d;
  sq_vec_t   [NumThreads-1:0]                sq_valid_q;
  sq_vec_t   [NumThreads-1:0]                sq_valid_d;
  sq_vec_t   [NumThreads-1:0]                sq_committed_q;
  sq_vec_t   [NumThreads-1:0]                sq_committed_d;
  seq_t      [NumThreads-1:0][SqEntries-1:0] sq_seq_q;
  seq_t      [NumThreads-1:0][SqEntries-1:0] sq_seq_d;
  sq_idx_t   [NumThreads-1:0]                sq_head_q;
  sq_idx_t   [NumThreads-1:0]                sq_head_d;
  sq_idx_t   [NumThreads-1:0]                sq_commit_q;
  sq_idx_t   [NumThreads-1:0]                sq_commit_d;
  sq_idx_t   [NumThreads-1:0]                sq_tail_q;
  sq_idx_t   [NumThreads-1:0]                sq_tail_d;
  sq_count_t [NumThreads-1:0]                sq_release_q;
  sq_count_t [NumThreads-1:0]                sq_release_d;

  // Expected allocations, commits and frees of this cycle
  lq_vec_t   [NumThreads-1:0]                lq_alloc;
  lq_vec_t   [NumThreads-1:0]                lq_commit;
  lq_vec_t   [NumThreads-1:0]                lq_kill;
  sq_vec_t   [NumThreads-1:0]                sq_alloc;
  sq_vec_t   [NumThreads-1:0]                sq_commit;
  sq_vec_t   [NumThreads-1:0]                sq_kill;
  sq_vec_t   [NumThreads-1:0]                sq_release;

  always_comb begin
    commit_count_t loads;
    commit_count_t stores;
    lq_entry_t lq_entry;
    sq_entry_t sq_entry;
    logic lq_found;
    logic sq_found;
    logic in_order;
    lq_count_t released_loads;
    sq_count_t released_stores;
    lq_idx_t lq_next;
    sq_idx_t sq_next;
    lq_valid_d = lq_valid_q;
    lq_seq_d = lq_seq_q;
    lq_head_d = lq_head_q;
    lq_tail_d = lq_tail_q;
    sq_valid_d = sq_valid_q;
    sq_committed_d = sq_committed_q;
    sq_seq_d = sq_seq_q;
    sq_head_d = sq_head_q;
    sq_commit_d = sq_commit_q;
    sq_tail_d = sq_tail_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      loads  = '0;
      stores = '0;
      if (commit_i.valid && commit_i.thread == ThreadW'(thread)) begin
        loads  = commit_i.loads;
        stores = commit_i.stores;
      end

      // Commit from the heads, kill the uncommitted entries that the flush names
      lq_commit[thread] = '0;
      lq_kill[thread] = '0;
      sq_commit[thread] = '0;
      sq_kill[thread] = '0;
      sq_release[thread] = '0;
      lq_found = 1'b0;
      lq_next = lq_tail_q[thread];
      released_loads = '0;
      for (int position = 0; position < LqEntries; position++) begin
        lq_entry = lq_head_q[thread][LqEntryW-1:0] + lq_entry_t'(position);
        lq_commit[thread][lq_entry] = 32'(position) < 32'(loads);
        lq_kill[thread][lq_entry] = lq_valid_q[thread][lq_entry] && 32'(position) >= 32'(loads) &&
            flush_kills(flush_i[thread], lq_seq_q[thread][lq_entry]);
        if (lq_kill[thread][lq_entry] && !lq_found) begin
          lq_found = 1'b1;
          lq_next  = lq_head_q[thread] + LqIdxW'(position);
        end
        released_loads = released_loads + lq_count_t'(lq_commit[thread][lq_entry]);
      end

      sq_found = 1'b0;
      sq_next = sq_tail_q[thread];
      in_order = 1'b1;
      released_stores = '0;
      for (int position = 0; position < SqEntries; position++) begin
        sq_entry = sq_commit_q[thread][SqEntryW-1:0] + sq_entry_t'(position);
        sq_commit[thread][sq_entry] = 32'(position) < 32'(stores);
        sq_entry = sq_head_q[thread][SqEntryW-1:0] + sq_entry_t'(position);
        in_order = in_order && sq_valid_q[thread][sq_entry] && sq_performed_i[thread][sq_entry];
        sq_release[thread][sq_entry] = in_order;
        released_stores = released_stores + sq_count_t'(in_order);
      end
      for (int position = 0; position < SqEntries; position++) begin
        sq_entry = sq_head_q[thread][SqEntryW-1:0] + sq_entry_t'(position);
        sq_kill[thread][sq_entry] = sq_valid_q[thread][sq_entry] &&
            !sq_committed_q[thread][sq_entry] && !sq_commit[thread][sq_entry] &&
            flush_kills(flush_i[thread], sq_seq_q[thread][sq_entry]);
        if (sq_kill[thread][sq_entry] && !sq_found) begin
          sq_found = 1'b1;
          sq_next  = sq_head_q[thread] + SqIdxW'(position);
        end
      end

      // Allocate the dispatched slots that the flush leaves alive
      lq_alloc[thread] = '0;
      sq_alloc[thread] = '0;
      if (dispatch_i.valid && dispatch_i.thread == ThreadW'(thread)) begin
        for (int slot = 0; slot < DispatchWidth; slot++) begin
          if (dispatch_i.slot[slot].valid && !flush_kills(
                  flush_i[thread], dispatch_i.slot[slot].seq
              )) begin
            if (dispatch_i.slot[slot].kind == MemLoad) begin
              lq_entry = dispatch_i.slot[slot].lq_idx[LqEntryW-1:0];
              lq_alloc[thread][lq_entry] = 1'b1;
              lq_seq_d[thread][lq_entry] = dispatch_i.slot[slot].seq;
              lq_next = lq_next + LqIdxW'(1);
            end else begin
              sq_entry = dispatch_i.slot[slot].sq_idx[SqEntryW-1:0];
              sq_alloc[thread][sq_entry] = 1'b1;
              sq_seq_d[thread][sq_entry] = dispatch_i.slot[slot].seq;
              sq_next = sq_next + SqIdxW'(1);
            end
          end
        end
      end

      // Move the expected pointers
      lq_valid_d[thread] = (lq_valid_q[thread] & ~lq_commit[thread] & ~lq_kill[thread]) |
          lq_alloc[thread];
      lq_head_d[thread] = lq_head_q[thread] + LqIdxW'(loads);
      lq_tail_d[thread] = lq_next;
      lq_release_d[thread] = released_loads;
      sq_valid_d[thread] = (sq_valid_q[thread] & ~sq_release[thread] & ~sq_kill[thread]) |
          sq_alloc[thread];
      sq_committed_d[thread] = (sq_committed_q[thread] | sq_commit[thread]) & ~sq_release[thread];
      sq_head_d[thread] = sq_head_q[thread] + SqIdxW'(released_stores);
      sq_commit_d[thread] = sq_commit_q[thread] + SqIdxW'(stores);
      sq_tail_d[thread] = sq_next;
      sq_release_d[thread] = released_stores;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_valid_q <= '0;
      lq_seq_q <= '0;
      lq_head_q <= '0;
      lq_tail_q <= '0;
      lq_release_q <= '0;
      sq_valid_q <= '0;
      sq_committed_q <= '0;
      sq_seq_q <= '0;
      sq_head_q <= '0;
      sq_commit_q <= '0;
      sq_tail_q <= '0;
      sq_release_q <= '0;
    end else begin
      lq_valid_q <= lq_valid_d;
      lq_seq_q <= lq_seq_d;
      lq_head_q <= lq_head_d;
      lq_tail_q <= lq_tail_d;
      lq_release_q <= lq_release_d;
      sq_valid_q <= sq_valid_d;
      sq_committed_q <= sq_committed_d;
      sq_seq_q <= sq_seq_d;
      sq_head_q <= sq_head_d;
      sq_commit_q <= sq_commit_d;
      sq_tail_q <= sq_tail_d;
      sq_release_q <= sq_release_d;
    end
  end

  // Compare the unit with the expectation
  logic alloc_free;
  logic alloc_exact;
  logic queue_exact;
  logic free_exact;
  logic committed_kept;
  logic release_exact;
  logic pointers_exact;

  always_comb begin
    alloc_free = 1'b1;
    alloc_exact = 1'b1;
    queue_exact = 1'b1;
    free_exact = 1'b1;
    committed_kept = 1'b1;
    release_exact = 1'b1;
    pointers_exact = 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      alloc_free = alloc_free && (lq_alloc_i[thread] & lq_valid_i[thread]) == '0 &&
          (sq_alloc_i[thread] & sq_valid_i[thread]) == '0;
      alloc_exact = alloc_exact && lq_alloc_i[thread] == lq_alloc[thread] &&
          sq_alloc_i[thread] == sq_alloc[thread];
      queue_exact = queue_exact && lq_valid_i[thread] == lq_valid_q[thread] &&
          sq_valid_i[thread] == sq_valid_q[thread];
      free_exact = free_exact && lq_free_i[thread] == ((lq_commit[thread] & lq_valid_q[thread]) |
          lq_kill[thread]) && sq_free_i[thread] == (sq_release[thread] | sq_kill[thread]) &&
          sq_commit_i[thread] == sq_commit[thread];
      committed_kept = committed_kept &&
          (sq_free_i[thread] & sq_committed_q[thread] & ~sq_release[thread]) == '0;
      release_exact = release_exact && release_i[thread].loads == lq_release_q[thread] &&
          release_i[thread].stores == sq_release_q[thread];
      pointers_exact = pointers_exact && lq_head_i[thread] == lq_head_q[thread] &&
          lq_tail_i[thread] == lq_tail_q[thread] && sq_head_i[thread] == sq_head_q[thread] &&
          sq_commit_ptr_i[thread] == sq_commit_q[thread] && sq_tail_i[thread] == sq_tail_q[thread];
    end
  end

`ifdef YSMT_FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (alloc_free);
      assert (alloc_exact);
      assert (queue_exact);
      assert (free_exact);
      assert (committed_kept);
      assert (release_exact);
      assert (pointers_exact);
    end
  end
`else
  AllocIntoFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_free)
  else $error("[%0t] dispatch allocates a valid entry", $time);

  AllocExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_exact)
  else
    $error(
        "[%0t] allocation %h/%h, expected %h/%h", $time, lq_alloc_i, sq_alloc_i, lq_alloc, sq_alloc
    );

  QueueExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_exact)
  else
    $error(
        "[%0t] valid entries %h/%h, expected %h/%h",
        $time,
        lq_valid_i,
        sq_valid_i,
        lq_valid_q,
        sq_valid_q
    );

  FreeExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_exact)
  else
    $error(
        "[%0t] freed %h/%h, expected %h/%h",
        $time,
        lq_free_i,
        sq_free_i,
        (lq_commit & lq_valid_q) | lq_kill,
        sq_release | sq_kill
    );

  CommittedNotKilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_kept)
  else $error("[%0t] a committed store is freed before it is performed", $time);

  ReleaseExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_exact)
  else
    $error(
        "[%0t] release %h, expected loads %h stores %h",
        $time,
        release_i,
        lq_release_q,
        sq_release_q
    );

  PointersExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointers_exact)
  else $error("[%0t] queue pointers differ from the expected ones", $time);
`endif

endmodule
