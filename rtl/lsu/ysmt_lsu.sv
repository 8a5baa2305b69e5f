// Yola-SMT load-store unit

`include "ysmt_assert.svh"

module ysmt_lsu
  import ysmt_lsu_pkg::*;
#(
    parameter paddr_t MemBase  = DefaultMemBase,
    parameter paddr_t MemLimit = DefaultMemLimit
) (
    input logic clk_i,
    input logic rst_ni,

    // Core side
    input  lsu_dispatch_t                   dispatch_i,
    input  lsu_load_req_t                   load_i,
    input  lsu_store_req_t                  store_i,
    input  lsu_commit_t                     commit_i,
    input  lsu_flush_t     [NumThreads-1:0] flush_i,
    output lsu_release_t   [NumThreads-1:0] release_o,
    output lsu_status_t                     load_status_o,
    output lsu_cpl_t                        load_cpl_o,
    output lsu_cpl_t                        late_cpl_o,
    output lsu_cpl_t                        store_cpl_o,
    output logic                            slot_req_o,
    output thread_mask_t                    careful_o,
    output thread_mask_t                    write_error_o,

    // Data cache side
    output dc_read_req_t   dc_read_o,
    input  dc_read_resp_t  dc_read_i,
    output dc_write_req_t  dc_write_o,
    input  dc_write_resp_t dc_write_i,
    input  dc_line_t       dc_fill_i,
    input  dc_line_t       dc_inval_i
);

  // Allocation
  lq_vec_t       [NumThreads-1:0]                lq_alloc;
  load_alloc_t   [ LqEntries-1:0]                lq_alloc_data;
  lq_vec_t       [NumThreads-1:0]                lq_free;
  lq_idx_t       [NumThreads-1:0]                lq_head;
  sq_vec_t       [NumThreads-1:0]                sq_alloc;
  store_alloc_t  [ SqEntries-1:0]                sq_alloc_data;
  sq_vec_t       [NumThreads-1:0]                sq_commit;
  sq_vec_t       [NumThreads-1:0]                sq_free;
  sq_idx_t       [NumThreads-1:0]                sq_head;
  lq_vec_t       [NumThreads-1:0]                lq_valid;
  lq_vec_t       [NumThreads-1:0]                lq_done;
  seq_t          [NumThreads-1:0][LqEntries-1:0] lq_seq;
  sq_vec_t       [NumThreads-1:0]                sq_valid;
  sq_vec_t       [NumThreads-1:0]                sq_committed;
  sq_vec_t       [NumThreads-1:0]                sq_performed;
  seq_t          [NumThreads-1:0][SqEntries-1:0] sq_seq;

  // Load pipeline and load queue
  load_replay_t                                  replay;
  load_issue_t                                   load_issue;
  load_mark_t                                    load_mark;
  load_finish_t                                  load_finish;
  line_search_t                                  line_search;
  logic                                          line_search_hit;
  load_search_t                                  load_search;
  logic                                          load_search_hit;
  lq_vec_t       [NumThreads-1:0]                hold_fence;
  lq_vec_t       [NumThreads-1:0]                hold_careful;

  // Store pipeline, store queue and drain
  store_write_t                                  store_write;
  store_search_t                                 store_search;
  store_match_t                                  store_match;
  thread_t                                       forward_thread;
  sq_entry_t                                     forward_entry;
  xlen_t                                         forward_data;
  byte_mask_t                                    forward_mask;
  store_entry_t  [NumThreads-1:0][SqEntries-1:0] sq_entries;
  sq_vec_t       [NumThreads-1:0][SqEntries-1:0] same_word;
  sq_vec_t       [NumThreads-1:0][SqEntries-1:0] older;
  sq_point_t     [NumThreads-1:0]                fence;
  sq_point_t     [NumThreads-1:0]                addrless;
  store_group_t                                  drain_send;
  store_group_t                                  drain_answer;
  cache_answer_e                                 drain_answer_kind;
  sq_vec_t       [NumThreads-1:0]                fence_pass;
  sq_vec_t       [NumThreads-1:0]                store_performed;

  ysmt_lsu_alloc u_alloc (
      .clk_i,
      .rst_ni,
      .dispatch_i,
      .commit_i,
      .flush_i,
      .release_o,
      .lq_valid_i(lq_valid),
      .lq_done_i(lq_done),
      .lq_seq_i(lq_seq),
      .sq_valid_i(sq_valid),
      .sq_committed_i(sq_committed),
      .sq_performed_i(sq_performed),
      .sq_performing_i(store_performed),
      .sq_seq_i(sq_seq),
      .lq_alloc_o(lq_alloc),
      .lq_alloc_data_o(lq_alloc_data),
      .lq_free_o(lq_free),
      .sq_alloc_o(sq_alloc),
      .sq_alloc_data_o(sq_alloc_data),
      .sq_commit_o(sq_commit),
      .sq_free_o(sq_free),
      .lq_head_o(lq_head),
      .sq_head_o(sq_head)
  );

  ysmt_lsu_load_queue u_load_queue (
      .clk_i,
      .rst_ni,
      .alloc_i(lq_alloc),
      .alloc_data_i(lq_alloc_data),
      .free_i(lq_free),
      .head_i(lq_head),
      .issue_i(load_issue),
      .mark_i(load_mark),
      .finish_i(load_finish),
      .fill_i(dc_fill_i),
      .inval_i(dc_inval_i),
      .write_valid_i(dc_write_o.valid),
      .write_thread_i(dc_write_o.thread),
      .write_word_i(dc_write_o.word),
      .performed_i(store_performed),
      .fence_i(fence),
      .addrless_i(addrless),
      .careful_i(careful_o),
      .load_search_i(load_search),
      .load_search_hit_o(load_search_hit),
      .line_search_i(line_search),
      .line_search_hit_o(line_search_hit),
      .hold_fence_o(hold_fence),
      .hold_careful_o(hold_careful),
      .port_busy_i(load_i.valid),
      .replay_o(replay),
      .slot_req_o,
      .valid_o(lq_valid),
      .done_o(lq_done),
      .seq_o(lq_seq)
  );

  ysmt_lsu_store_queue u_store_queue (
      .clk_i,
      .rst_ni,
      .alloc_i(sq_alloc),
      .alloc_data_i(sq_alloc_data),
      .commit_i(sq_commit),
      .free_i(sq_free),
      .head_i(sq_head),
      .write_i(store_write),
      .search_i(store_search),
      .match_o(store_match),
      .forward_thread_i(forward_thread),
      .forward_entry_i(forward_entry),
      .forward_data_o(forward_data),
      .forward_mask_o(forward_mask),
      .send_i(drain_send),
      .answer_i(drain_answer),
      .answer_kind_i(drain_answer_kind),
      .pass_i(fence_pass),
      .fill_i(dc_fill_i),
      .entries_o(sq_entries),
      .same_word_o(same_word),
      .older_o(older),
      .fence_o(fence),
      .addrless_o(addrless),
      .valid_o(sq_valid),
      .committed_o(sq_committed),
      .performed_o(sq_performed),
      .seq_o(sq_seq)
  );

  ysmt_lsu_load_pipe #(
      .MemBase (MemBase),
      .MemLimit(MemLimit)
  ) u_load_pipe (
      .clk_i,
      .rst_ni,
      .load_i,
      .flush_i,
      .load_status_o,
      .load_cpl_o,
      .late_cpl_o,
      .replay_i(replay),
      .issue_o(load_issue),
      .mark_o(load_mark),
      .finish_o(load_finish),
      .line_search_o(line_search),
      .line_search_hit_i(line_search_hit),
      .hold_fence_i(hold_fence),
      .hold_careful_i(hold_careful),
      .store_search_o(store_search),
      .store_match_i(store_match),
      .forward_thread_o(forward_thread),
      .forward_entry_o(forward_entry),
      .forward_data_i(forward_data),
      .forward_mask_i(forward_mask),
      .dc_read_o,
      .dc_read_i
  );

  ysmt_lsu_store_pipe #(
      .MemBase (MemBase),
      .MemLimit(MemLimit)
  ) u_store_pipe (
      .clk_i,
      .rst_ni,
      .store_i,
      .dispatch_i,
      .flush_i,
      .store_cpl_o,
      .load_cpl_i(load_cpl_o),
      .late_cpl_i(late_cpl_o),
      .write_o(store_write),
      .load_search_o(load_search),
      .load_search_hit_i(load_search_hit),
      .careful_o
  );

  ysmt_lsu_drain u_drain (
      .clk_i,
      .rst_ni,
      .entries_i(sq_entries),
      .same_word_i(same_word),
      .older_i(older),
      .send_o(drain_send),
      .answer_o(drain_answer),
      .answer_kind_o(drain_answer_kind),
      .pass_o(fence_pass),
      .performed_o(store_performed),
      .dc_write_o,
      .dc_write_i,
      .write_error_o
  );

  // Assertions
`ifndef SYNTHESIS
  `YSMT_ASSERT_KNOWN(DispatchValidKnown, dispatch_i.valid)
  `YSMT_ASSERT_KNOWN(LoadValidKnown, load_i.valid)
  `YSMT_ASSERT_KNOWN(StoreValidKnown, store_i.valid)
  `YSMT_ASSERT_KNOWN(CommitValidKnown, commit_i.valid)

  // Loads and stores come only for dispatched, live entries with their own identity
  // The check reads a few fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  store_entry_t store_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load_entry_ok;
  logic store_entry_ok;

  assign store_entry = sq_entries[store_i.thread][store_i.sq_idx[SqEntryW-1:0]];
  assign load_entry_ok = lq_valid[load_i.thread][load_i.lq_idx[LqEntryW-1:0]] &&
      lq_seq[load_i.thread][load_i.lq_idx[LqEntryW-1:0]] == load_i.seq;
  assign store_entry_ok = store_entry.valid && !store_entry.fence &&
      store_entry.seq == store_i.seq && store_entry.lq_idx == store_i.lq_idx;

  `YSMT_ASSERT(LoadForOwnEntry, load_i.valid |-> load_entry_ok)
  `YSMT_ASSERT(StoreForOwnEntry, store_i.valid |-> store_entry_ok)

  // Record the loads and stores whose completion carried no exception and no refetch
  // A completion names its micro-op by sequence number, which is unique among the uncommitted
  // entries of its thread.
  lq_vec_t [NumThreads-1:0] load_clean_q;
  sq_vec_t [NumThreads-1:0] store_clean_q;

  // The check reads a few fields of the completion
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic clean_for(lsu_cpl_t completion, thread_t thread, seq_t seq);
    return completion.valid && completion.thread == thread && !completion.exception &&
        !completion.refetch && completion.seq == seq;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_clean_q  <= '0;
      store_clean_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int entry = 0; entry < LqEntries; entry++) begin
          if (lq_alloc[thread][entry]) begin
            load_clean_q[thread][entry] <= 1'b0;
          end else if (lq_valid[thread][entry] && (clean_for(
                  load_cpl_o, ThreadW'(thread), lq_seq[thread][entry]
              ) || clean_for(
                  late_cpl_o, ThreadW'(thread), lq_seq[thread][entry]
              ))) begin
            load_clean_q[thread][entry] <= 1'b1;
          end
        end
        for (int entry = 0; entry < SqEntries; entry++) begin
          if (sq_alloc[thread][entry]) begin
            store_clean_q[thread][entry] <= 1'b0;
          end else if (sq_valid[thread][entry] && !sq_entries[thread][entry].fence &&
                       !sq_committed[thread][entry] &&
                       clean_for(
                  store_cpl_o, ThreadW'(thread), sq_seq[thread][entry]
              )) begin
            store_clean_q[thread][entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Commit a load or store only from the cycle after such a completion
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_commit
    logic [CommitCountW-1:0] loads;

    assign loads = commit_i.valid && commit_i.thread == ThreadW'(thread) ? commit_i.loads : '0;

    for (genvar entry = 0; entry < LqEntries; entry++) begin : gen_load
      `YSMT_ASSERT(CommitLoadClean,
                   32'(lq_offset(
                       lq_entry_t'(entry), lq_head[thread][LqEntryW-1:0]
                   )) < 32'(loads) |-> load_clean_q[thread][entry])
    end
    for (genvar entry = 0; entry < SqEntries; entry++) begin : gen_store
      `YSMT_ASSERT(CommitStoreClean,
                   sq_commit[thread][entry] && !sq_entries[thread][entry].fence |->
                   store_clean_q[thread][entry])
    end
  end

  // Only the supported loads and stores are presented
  logic load_supported;
  logic store_supported;

  assign load_supported = (load_i.insn[6:0] == OpcodeLoad && load_i.insn[14:12] != 3'b111) ||
      (load_i.insn[6:0] == OpcodeLoadFp && load_i.insn[14:12] inside {3'b010, 3'b011});
  assign store_supported = (store_i.insn[6:0] == OpcodeStore && store_i.insn[14] == 1'b0) ||
      (store_i.insn[6:0] == OpcodeStoreFp && store_i.insn[14:12] inside {3'b010, 3'b011});

  `YSMT_ASSERT(LoadSupported, load_i.valid |-> load_supported)
  `YSMT_ASSERT(StoreSupported, store_i.valid |-> store_supported)
  `YSMT_ASSERT(
      MemRangeAligned,
      MemBase[WordOffsetW-1:0] == '0 && MemLimit[WordOffsetW-1:0] == '0 && MemBase < MemLimit)
`endif

endmodule
