// Every share stays under its cap

module partition_cap
  import ysmt_pkg::*;
(
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    input logic                                                            mode_static_i,
    input thread_shares_t [NumThreads-1:0]                                 shares_i,
    input thread_state_e  [NumThreads-1:0]                                 thread_state_i,
    input logic           [NumThreads-1:0]                                 miss_throttled_i,
    input logic           [NumThreads-1:0][RobCountW-1:0]                  rob_count_i,
    input logic           [     RobRowW:0]                                 rob_free_rows_i,
    input logic           [NumThreads-1:0][ RobBankW-1:0]                  rob_tail_room_i,
    input flush_t         [NumThreads-1:0]                                 flush_i,
    input sq_rewind_t     [NumThreads-1:0]                                 sq_rewind_i,
    input logic           [NumThreads-1:0]                                 sq_release_i,
    input logic                                                            r1_valid_i,
    input thread_t                                                         r1_thread_i,
    input count_t                                                          r1_count_i,
    input count_t                                                          r1_int_i,
    input count_t                                                          r1_fp_i,
    input count_t                                                          r1_store_i,
    input count_t         [ NumQueues-1:0]                                 r1_queue_i,
    input logic           [NumThreads-1:0][NumQueues-1:0][QueueCountW-1:0] queue_release_i,
    input logic           [NumThreads-1:0][      PregW:0]                  int_release_i,
    input logic           [NumThreads-1:0][      PregW:0]                  fp_release_i
);

  localparam int unsigned Pools = NumQueues + 2;

  logic init;

  partition_env env (
      .*,
      .init_o(init)
  );

  // Occupancy with the groups in R1 and R2 never passes the cap, nor the pool
  for (genvar pool = 0; pool < Pools; pool++) begin : gen_pool
    logic [PregW+3:0] total;
    always_comb begin
      total = '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        total += (PregW + 4)'(env.occupancy[thread][pool]);
      end
    end
    for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
      within_cap :
      assert property (@(posedge clk_i)
          init || env.occupancy[thread][pool] <= (PregW + 2)'(env.cap[thread][pool]));
    end
    within_pool :
    assert property (@(posedge clk_i) init || total <= (PregW + 4)'(resource_pool(
        resource_e'(int'(ResIq0) + pool)
    )));
  end

endmodule
