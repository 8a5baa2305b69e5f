// A running thread gets its minimum

module partition_minimum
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

  // Mode and shares change freely, within the share register rules
  partition_env #(
      .SharesHeld(1'b0)
  ) env (
      .*,
      .init_o(init)
  );

  // Pools that hold what every thread holds and the unmet minimums of the running threads
  logic [Pools-1:0] covered;

  for (genvar pool = 0; pool < Pools; pool++) begin : gen_covered
    logic [PregW+3:0] kept;
    always_comb begin
      kept = '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        logic [PregW+1:0] minimum;
        logic [PregW+1:0] occupancy;
        minimum   = (PregW + 2)'(env.minimum[thread][pool]);
        occupancy = env.occupancy[thread][pool];
        kept += (PregW + 4)'((thread_state_i[thread] == ThreadRunning && occupancy < minimum) ?
            minimum : occupancy);
      end
      covered[pool] = kept <= (PregW + 4)'(resource_pool(resource_e'(int'(ResIq0) + pool)));
    end
  end

  // Units a thread still needs to reach its minimum, as far as one group can take
  count_t [NumThreads-1:0][Pools-1:0] need_q;
  logic [NumThreads-1:0] running_q;
  logic [Pools-1:0] covered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
      running_q <= '0;
      covered_q <= '0;
    end else begin
      covered_q <= covered;
      for (int thread = 0; thread < NumThreads; thread++) begin
        running_q[thread] <= thread_state_i[thread] == ThreadRunning;
        for (int pool = 0; pool < Pools; pool++) begin
          logic [PregW+1:0] minimum;
          logic [PregW+1:0] occupancy;
          minimum   = (PregW + 2)'(env.minimum[thread][pool]);
          occupancy = env.occupancy[thread][pool];
          if (occupancy >= minimum) begin
            need_q[thread][pool] <= '0;
          end else if (minimum - occupancy > (PregW + 2)'(Width)) begin
            need_q[thread][pool] <= count_t'(Width);
          end else begin
            need_q[thread][pool] <= count_t'(minimum - occupancy);
          end
        end
      end
    end
  end

  // A covered pool stays covered until the minimums change or a thread starts running
  logic limits_changed;
  logic woken;

  assign limits_changed = mode_static_i != env.mode_static_q || shares_i != env.shares_q;
  always_comb begin
    woken = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      woken |= thread_state_i[thread] == ThreadRunning && !running_q[thread];
    end
  end

  for (genvar pool = 0; pool < Pools; pool++) begin : gen_kept
    minimums_kept :
    assert property (@(posedge clk_i)
        init || !covered_q[pool] || limits_changed || woken || covered[pool]);
  end

  // A running thread is allowed at least what it needs of every covered pool
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
    count_t [Pools-1:0] allow;
    always_comb begin
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        allow[queue_id] = env.queue_allow[thread][queue_id];
      end
      allow[NumQueues]   = env.int_allow[thread];
      allow[NumQueues+1] = env.fp_allow[thread];
    end
    for (genvar pool = 0; pool < Pools; pool++) begin : gen_pool
      minimum_allowed :
      assert property (@(posedge clk_i)
          init || !running_q[thread] || !covered_q[pool] || allow[pool] >= need_q[thread][pool]);
    end
  end

endmodule
