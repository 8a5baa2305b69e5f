// Free list under the release rules of rename

module ysmt_free_list_formal
  import ysmt_pkg::*;
#(
    parameter bit IsFp = 1'b0,
    localparam int unsigned NumPregs = IsFp ? NumFpPregs : NumIntPregs,
    localparam reg_class_e RegClass = IsFp ? RegFp : RegInt,
    localparam int unsigned FirstMapped = IsFp ? 0 : 1,
    localparam int unsigned MappedPerThread = IsFp ? 32 : 31,
    localparam int unsigned NumReleases = 3 * Width
) (
    input logic clk_i,
    input logic rst_ni,

    input thread_t                             alloc_thread_i,
    input count_t                              alloc_count_i,
    input preg_release_t [   NumReleases-1:0]  release_i,
    input preg_t         [         Width-1:0]  mask_preg_i,
    input logic          [         Width-1:0]  mask_slot_i,
    input logic          [         Width-1:0]  mask_after_i,
    input logic          [NumCheckpoints-1:0]  mask_thread_i,
    input logic          [NumCheckpoints-1:0]  mask_new_i,
    input logic          [NumCheckpoints-1:0]  mask_clear_i,
    input restore_t                            restore_i
);

  localparam int unsigned FirstFree = FirstMapped + MappedPerThread * NumThreads;
  localparam int unsigned BufferDepth = 2 * Width;

  preg_t [Width-1:0] cand;
  count_t cand_count;
  count_t cand_count_next;
  logic cand_any_next;
  logic [NumThreads-1:0][PregW:0] thread_regs;
  logic [NumPregs-1:0] free;

  ysmt_free_list #(
      .NumPregs       (NumPregs),
      .RegClass       (RegClass),
      .FirstMapped    (FirstMapped),
      .MappedPerThread(MappedPerThread),
      .NumReleases    (NumReleases)
  ) u_free_list (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_thread_i   (alloc_thread_i),
      .alloc_count_i    (alloc_count_i),
      .cand_o           (cand),
      .cand_count_o     (cand_count),
      .cand_count_next_o(cand_count_next),
      .cand_any_next_o  (cand_any_next),
      .release_i        (release_i),
      .mask_preg_i      (mask_preg_i),
      .mask_slot_i      (mask_slot_i),
      .mask_after_i     (mask_after_i),
      .mask_thread_i    (mask_thread_i),
      .mask_new_i       (mask_new_i),
      .mask_clear_i     (mask_clear_i),
      .restore_i        (restore_i),
      .thread_regs_o    (thread_regs),
      .free_o           (free)
  );

  ysmt_props_free_list #(
      .NumPregs (NumPregs),
      .FirstFree(FirstFree)
  ) u_props_free_list (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_count_i(alloc_count_i),
      .cand_i       (cand),
      .freed_i      (u_free_list.freed),
      .free_i       (free)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Take no more than the candidates, free only registers in use
  always_comb begin
    assume (alloc_count_i <= cand_count);
    assume (!restore_i.valid || 32'(restore_i.cp_id) < NumCheckpoints);
    assume ((u_free_list.freed & free) == '0);
    assume ((u_free_list.released & u_free_list.restored) == '0);
    for (int index = 0; index < NumReleases; index++) begin
      if (release_i[index].valid && release_i[index].rclass == RegClass) begin
        assume (32'(release_i[index].preg) >= FirstMapped);
        assume (32'(release_i[index].preg) < NumPregs);
        for (int other = index + 1; other < NumReleases; other++) begin
          if (release_i[other].valid && release_i[other].rclass == RegClass) begin
            assume (release_i[other].preg != release_i[index].preg);
          end
        end
      end
    end
  end

  // Strengthen the induction with the buffer invariants
  logic buffer_ok;

  always_comb begin
    logic [NumPregs-1:0] seen;
    buffer_ok = u_free_list.buffer_count_q <= BufferDepth;
    seen = '0;
    for (int slot = 0; slot < BufferDepth; slot++) begin
      if (32'(u_free_list.buffer_count_q) > slot) begin
        if (32'(u_free_list.buffer_q[slot]) >= NumPregs || seen[u_free_list.buffer_q[slot]] ||
            u_free_list.available_q[u_free_list.buffer_q[slot]]) begin
          buffer_ok = 1'b0;
        end
        seen[u_free_list.buffer_q[slot]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (buffer_ok);
    end
  end

endmodule
