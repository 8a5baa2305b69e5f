// Share partition properties

module ysmt_props_partition
  import ysmt_pkg::*;
#(
    parameter int unsigned WideW = ShareW + 4,
    parameter int unsigned RoomW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                           mode_static_i,
    input thread_shares_t [  NumThreads-1:0]                              shares_i,
    input thread_state_e  [  NumThreads-1:0]                              thread_state_i,
    input logic                                                           r1_valid_i,
    input thread_t                                                        r1_thread_i,
    input count_t                                                         int_free_next_i,
    input count_t                                                         fp_free_next_i,
    input logic signed    [  NumThreads-1:0][NumResources-1:0][WideW-1:0] held_i,
    input share_count_t   [  NumThreads-1:0][NumResources-1:0]            minimum_i,
    input share_count_t   [  NumThreads-1:0][NumResources-1:0]            cap_i,
    input logic           [NumResources-1:0][       RoomW-1:0]            r1_take_i,
    input count_t         [  NumThreads-1:0]                              int_allow_i,
    input count_t         [  NumThreads-1:0]                              fp_allow_i,
    input count_t         [  NumThreads-1:0][   NumQueues-1:0]            queue_allow_i
);

  // Queue entries and registers, the resources after the ROB
  localparam int unsigned FirstPool = int'(ResIq0);
  localparam int unsigned Pools = NumResources - FirstPool;

  logic signed [NumThreads-1:0][Pools-1:0][WideW-1:0] occupancy;
  count_t [NumThreads-1:0][Pools-1:0] need;
  count_t [NumThreads-1:0][Pools-1:0] allow;
  logic [NumThreads-1:0] running_q;
  logic mode_static_q;
  thread_shares_t [NumThreads-1:0] shares_q;
  logic [NumResources-1:0] covered;
  logic limits_changed;
  logic woken;

  // Occupancy with the groups in R2 and R1
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int pool = 0; pool < Pools; pool++) begin
        occupancy[thread][pool] = held_i[thread][FirstPool+pool];
        if (r1_valid_i && r1_thread_i == thread_t'(thread)) begin
          occupancy[thread][pool] += WideW'(r1_take_i[FirstPool+pool]);
        end
      end
    end
  end

  // Units short of the minimum_i, as far as one group can take, and the allowances
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int pool = 0; pool < Pools; pool++) begin
        logic signed [WideW-1:0] gap;
        gap = WideW'(minimum_i[thread][FirstPool+pool]) - occupancy[thread][pool];
        if (gap <= 0) begin
          need[thread][pool] = '0;
        end else if (gap > WideW'(Width)) begin
          need[thread][pool] = count_t'(Width);
        end else begin
          need[thread][pool] = count_t'(gap);
        end
      end
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        allow[thread][queue_id] = queue_allow_i[thread][queue_id];
      end
      allow[thread][NumQueues]   = int_allow_i[thread];
      allow[thread][NumQueues+1] = fp_allow_i[thread];
    end
  end

  // Pools that hold what every thread holds and the unmet minimums of the running threads
  always_comb begin
    for (int resource = 0; resource < NumResources; resource++) begin
      logic signed [WideW+2:0] kept;
      kept = '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        logic signed [WideW-1:0] held;
        logic signed [WideW-1:0] minimum;
        held = held_i[thread][resource];
        if (r1_valid_i && r1_thread_i == thread_t'(thread)) begin
          held += WideW'(r1_take_i[resource]);
        end
        minimum = WideW'(minimum_i[thread][resource]);
        kept += (WideW + 3)'((thread_state_i[thread] == ThreadRunning && held < minimum) ?
                             minimum : held);
      end
      covered[resource] = kept <= (WideW + 3)'(resource_pool(resource_e'(resource)));
    end
  end

  // Note the limits and the running threads of the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      mode_static_q <= 1'b0;
      shares_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        running_q[thread] <= thread_state_i[thread] == ThreadRunning;
      end
      mode_static_q <= mode_static_i;
      shares_q <= shares_i;
    end
  end

  assign limits_changed = mode_static_i != mode_static_q || shares_i != shares_q;

  always_comb begin
    woken = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      woken |= thread_state_i[thread] == ThreadRunning && !running_q[thread];
    end
  end

  // A covered pool stays covered until the minimums change or a thread starts running
  for (genvar resource = 0; resource < NumResources; resource++) begin : gen_covered
    MinimumsKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        covered[resource] ##1 !limits_changed && !woken |-> covered[resource])
    else $error("[%0t] pool %0d no longer covers the unmet minimums", $time, resource);
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread
    for (genvar pool = 0; pool < Pools; pool++) begin : gen_pool
      localparam int unsigned Resource = FirstPool + pool;

      // Occupancy above a cap_i that held_i for a cycle never grows
      CapHeld :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          occupancy[thread][pool] > WideW'(cap_i[thread][Resource])
          && cap_i[thread][Resource] == $past(
          cap_i[thread][Resource]
      ) |-> occupancy[thread][pool] <= $past(
          occupancy[thread][pool]
      ))
      else $error("[%0t] thread %0d passed its cap_i of resource %0d", $time, thread, Resource);

      // A running thread is allowed its minimum of a covered pool, up to the free registers
      if (Resource == int'(ResIntReg) || Resource == int'(ResFpReg)) begin : gen_register
        count_t free_next;
        assign free_next = (Resource == int'(ResIntReg)) ? int_free_next_i : fp_free_next_i;
        MinimumAllowed :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            covered[Resource] && thread_state_i[thread] == ThreadRunning |=>
            allow[thread][pool] >= ($past(
            need[thread][pool]
        ) < $past(
            free_next
        ) ? $past(
            need[thread][pool]
        ) : $past(
            free_next
        )))
        else
          $error("[%0t] thread %0d refused its minimum_i of resource %0d", $time, thread, Resource);
      end else begin : gen_queue
        MinimumAllowed :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            covered[Resource] && thread_state_i[thread] == ThreadRunning |=>
            allow[thread][pool] >= $past(
            need[thread][pool]
        ))
        else
          $error("[%0t] thread %0d refused its minimum_i of resource %0d", $time, thread, Resource);
      end
    end
  end

endmodule

bind ysmt_partition ysmt_props_partition u_props_partition (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mode_static_i  (mode_static_i),
    .shares_i       (shares_i),
    .thread_state_i (thread_state_i),
    .r1_valid_i     (r1_valid_i),
    .r1_thread_i    (r1_thread_i),
    .int_free_next_i(int_free_next_i),
    .fp_free_next_i (fp_free_next_i),
    .held_i         (held),
    .minimum_i      (minimum),
    .cap_i          (cap),
    .r1_take_i      (r1_take),
    .int_allow_i    (int_allow_o),
    .fp_allow_i     (fp_allow_o),
    .queue_allow_i  (queue_allow_o)
);
