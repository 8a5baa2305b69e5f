// Slot request of the load queue under free inputs

module ysmt_lsu_slot_formal
  import ysmt_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lq_vec_t      [NumThreads-1:0] alloc_i,
    input load_alloc_t  [ LqEntries-1:0] alloc_data_i,
    input lq_vec_t      [NumThreads-1:0] free_i,
    input lq_idx_t      [NumThreads-1:0] head_i,
    input load_issue_t                   issue_i,
    input load_mark_t                    mark_i,
    input load_finish_t                  finish_i,
    input dc_line_t                      fill_i,
    input dc_line_t                      inval_i,
    input logic                          write_valid_i,
    input thread_t                       write_thread_i,
    input word_addr_t                    write_word_i,
    input sq_vec_t      [NumThreads-1:0] performed_i,
    input sq_point_t    [NumThreads-1:0] fence_i,
    input sq_point_t    [NumThreads-1:0] addrless_i,
    input thread_mask_t                  careful_i,
    input load_search_t                  load_search_i,
    input line_search_t                  line_search_i,
    input logic                          port_busy_i
);

  logic load_search_hit;
  logic line_search_hit;
  lq_vec_t [NumThreads-1:0] hold_fence;
  lq_vec_t [NumThreads-1:0] hold_careful;
  load_replay_t replay;
  logic slot_req;
  lq_vec_t [NumThreads-1:0] valid;
  lq_vec_t [NumThreads-1:0] done;
  seq_t [NumThreads-1:0][LqEntries-1:0] seq;

  ysmt_lsu_load_queue u_load_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc_i),
      .alloc_data_i     (alloc_data_i),
      .free_i           (free_i),
      .head_i           (head_i),
      .issue_i          (issue_i),
      .mark_i           (mark_i),
      .finish_i         (finish_i),
      .fill_i           (fill_i),
      .inval_i          (inval_i),
      .write_valid_i    (write_valid_i),
      .write_thread_i   (write_thread_i),
      .write_word_i     (write_word_i),
      .performed_i      (performed_i),
      .fence_i          (fence_i),
      .addrless_i       (addrless_i),
      .careful_i        (careful_i),
      .load_search_i    (load_search_i),
      .load_search_hit_o(load_search_hit),
      .line_search_i    (line_search_i),
      .line_search_hit_o(line_search_hit),
      .hold_fence_o     (hold_fence),
      .hold_careful_o   (hold_careful),
      .port_busy_i      (port_busy_i),
      .replay_o         (replay),
      .slot_req_o       (slot_req),
      .valid_o          (valid),
      .done_o           (done),
      .seq_o            (seq)
  );

  ysmt_lsu_props_slot u_props_slot (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_any_i   (u_load_queue.ready_any),
      .port_busy_i   (port_busy_i),
      .replay_valid_i(replay.valid),
      .slot_req_i    (slot_req)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Tie the checker to the request counter so that the induction closes in one step
  always_comb begin
    if (rst_ni) begin
      assert (u_props_slot.wait_q == u_load_queue.slot_wait_q);
      assert (u_props_slot.recent_q == u_load_queue.slot_recent_q);
    end
  end

  // Reach two requests eight cycles apart
  logic [SlotWait-1:0] seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      seen_q <= {seen_q[SlotWait-2:0], slot_req};
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (slot_req && seen_q[SlotWait-1]);
    end
  end

endmodule
