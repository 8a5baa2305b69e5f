// Property checkers bound into the load-store unit

bind ysmt_lsu_alloc ysmt_lsu_props_alloc u_props_alloc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dispatch_i     (dispatch_i),
    .commit_i       (commit_i),
    .flush_i        (flush_i),
    .release_i      (release_o),
    .lq_valid_i     (lq_valid_i),
    .sq_valid_i     (sq_valid_i),
    .sq_performed_i (sq_performed_i | sq_performing_i),
    .lq_alloc_i     (lq_alloc_o),
    .lq_free_i      (lq_free_o),
    .sq_alloc_i     (sq_alloc_o),
    .sq_commit_i    (sq_commit_o),
    .sq_free_i      (sq_free_o),
    .lq_head_i      (lq_head_o),
    .lq_tail_i      (lq_tail_q),
    .sq_head_i      (sq_head_o),
    .sq_commit_ptr_i(sq_commit_q),
    .sq_tail_i      (sq_tail_q)
);

// The drain works from the age matrix, so its checker is bound at the top, where the heads are
bind ysmt_lsu ysmt_lsu_props_drain u_props_drain (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .entries_i      (sq_entries),
    .head_i         (sq_head),
    .same_word_i    (same_word),
    .older_i        (older),
    .send_i         (drain_send),
    .answer_i       (drain_answer),
    .pass_i         (fence_pass),
    .performed_i    (store_performed),
    .dc_write_i     (dc_write_o),
    .dc_write_resp_i(dc_write_i),
    .write_error_i  (write_error_o)
);

bind ysmt_lsu_load_queue ysmt_lsu_props_slot u_props_slot (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ready_any_i   (ready_any),
    .port_busy_i   (port_busy_i),
    .replay_valid_i(replay_o.valid),
    .slot_req_i    (slot_req_o)
);

// The progress checker reads the load entries through the load queue instance
bind ysmt_lsu ysmt_lsu_props_progress u_props_progress (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lq_entries_i(u_load_queue.entries_q),
    .lq_head_i   (lq_head),
    .sq_entries_i(sq_entries),
    .careful_i   (careful_o),
    .mark_i      (load_mark),
    .replay_i    (replay),
    .port_busy_i (load_i.valid)
);
