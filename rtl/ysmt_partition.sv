// Per-thread allowances and shares

`include "ysmt_assert.svh"

module ysmt_partition
  import ysmt_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Shares, mode and thread state
    input logic                            mode_static_i,
    input thread_shares_t [NumThreads-1:0] shares_i,
    input thread_state_e  [NumThreads-1:0] thread_state_i,
    input logic           [NumThreads-1:0] miss_throttled_i,

    // Registered occupancy
    input logic   [NumThreads-1:0][  RobCountW-1:0]                  rob_count_i,
    input logic   [     RobRowW:0]                                   rob_free_rows_i,
    input logic   [NumThreads-1:0][   RobBankW-1:0]                  rob_tail_room_i,
    input logic   [ NumQueues-1:0][QueueCountW-1:0]                  queue_free_i,
    input logic   [NumThreads-1:0][  NumQueues-1:0][QueueCountW-1:0] queue_count_i,
    input logic   [NumThreads-1:0][        PregW:0]                  int_regs_i,
    input logic   [NumThreads-1:0][        PregW:0]                  fp_regs_i,
    input count_t                                                    int_free_next_i,
    input count_t                                                    fp_free_next_i,
    input logic                                                      int_free_any_i,
    input logic                                                      fp_free_any_i,

    // Flushes and store-queue credits
    input flush_t     [NumThreads-1:0] flush_i,
    input sq_rewind_t [NumThreads-1:0] sq_rewind_i,
    input logic       [NumThreads-1:0] sq_release_i,

    // Group admitted in R1
    input logic                    r1_valid_i,
    input thread_t                 r1_thread_i,
    input count_t                  r1_count_i,
    input count_t                  r1_int_i,
    input count_t                  r1_fp_i,
    input count_t                  r1_store_i,
    input count_t  [NumQueues-1:0] r1_queue_i,

    // Allowances of the next R1, registered
    output count_t [NumThreads-1:0]                rob_allow_o,
    output count_t [NumThreads-1:0]                int_allow_o,
    output count_t [NumThreads-1:0]                fp_allow_o,
    output count_t [NumThreads-1:0]                store_allow_o,
    output count_t [NumThreads-1:0][NumQueues-1:0] queue_allow_o,

    // Room for one more unit in the next R1, for thread choice
    output logic [NumThreads-1:0]                rob_room_o,
    output logic [NumThreads-1:0]                int_room_o,
    output logic [NumThreads-1:0]                fp_room_o,
    output logic [NumThreads-1:0]                store_room_o,
    output logic [NumThreads-1:0][NumQueues-1:0] queue_room_o,

    // Store index of the next store of each thread, for R2
    output sq_idx_t [NumThreads-1:0] sq_tail_o,

    // ROB minimum in force, for the age guard of the thread choice
    output share_count_t [NumThreads-1:0] rob_minimum_o
);

  localparam int unsigned WideW = ShareW + 4;
  localparam int unsigned RoomW = 5;
  localparam int unsigned RowUnits = RobBanks;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [QueueCountW+1:0] left_t;
  typedef logic [RoomW-1:0] room_t;

  // Clamp a remaining count to 0..Width
  function automatic count_t clamp_allow(left_t remaining);
    count_t allow;
    if (remaining < 0) begin
      allow = '0;
    end else if (remaining > left_t'(Width)) begin
      allow = count_t'(Width);
    end else begin
      allow = count_t'(remaining);
    end
    return allow;
  endfunction

  // Saturate a share room to 0..2*Width, which is all the late correction can tell apart
  function automatic room_t saturate_room(wide_t room);
    room_t saturated;
    if (room < 0) begin
      saturated = '0;
    end else if (room > wide_t'(2 * Width)) begin
      saturated = room_t'(2 * Width);
    end else begin
      saturated = room_t'(room);
    end
    return saturated;
  endfunction

  function automatic room_t room_min(room_t first, room_t second);
    return (first < second) ? first : second;
  endfunction

  // R2 group
  logic r2_valid_q;
  thread_t r2_thread_q;
  count_t r2_count_q;
  count_t r2_store_q;
  count_t [NumQueues-1:0] r2_queue_q;
  sq_idx_t [NumThreads-1:0] sq_tail_q;
  sq_idx_t [NumThreads-1:0] sq_head_q;

  // Rows held by each thread, from its count and its tail room
  logic [NumThreads-1:0][RobRowW:0] rows_held;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic [ RobBankW-1:0] head_bank;
      logic [RobCountW+1:0] span;
      head_bank = RobBankW'(-rob_tail_room_i[thread] - RobBankW'(rob_count_i[thread]));
      span = (RobCountW + 2)'(rob_count_i[thread]) + (RobCountW + 2)'(head_bank) +
          (RobCountW + 2)'(rob_tail_room_i[thread]);
      rows_held[thread] = (RobRowW + 1)'(span >> RobBankW);
    end
  end

  // Take the R2 group off the registered counts
  logic [NumThreads-1:0][RobBankW-1:0] r2_room;
  logic r2_new_row;
  logic [RobRowW+1:0] r2_rows;
  left_t [NumQueues-1:0] queue_left;
  left_t [NumThreads-1:0] store_left;

  assign r2_new_row = r2_valid_q && RobCountW'(r2_count_q) > RobCountW'(rob_tail_room_i[r2_thread_q]);

  always_comb begin
    sq_idx_t outstanding;
    r2_room = rob_tail_room_i;
    r2_rows = (RobRowW + 2)'(rob_free_rows_i) - (RobRowW + 2)'(r2_new_row);
    if (r2_valid_q) begin
      r2_room[r2_thread_q] = r2_room[r2_thread_q] - RobBankW'(r2_count_q);
    end
    for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
      queue_left[queue_id] = left_t'(queue_free_i[queue_id]) - left_t'(r2_queue_q[queue_id]);
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      outstanding = sq_tail_q[thread] - sq_head_q[thread];
      store_left[thread] = left_t'(SqEntries) - left_t'(outstanding);
      if (r2_valid_q && r2_thread_q == ThreadW'(thread)) begin
        store_left[thread] = store_left[thread] - left_t'(r2_store_q);
      end
    end
  end

  // Effective minimum and cap of every thread and resource
  share_count_t [NumThreads-1:0][NumResources-1:0] minimum;
  share_count_t [NumThreads-1:0][NumResources-1:0] cap;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int resource = 0; resource < NumResources; resource++) begin
        share_t share;
        share = mode_static_i ? share_static(resource_e'(resource)) : shares_i[thread][resource];
        minimum[thread][resource] = share.minimum;
        cap[thread][resource] = share.cap;

        // A miss-throttled thread does not grow past its minimum
        if (miss_throttled_i[thread] && share.minimum < share.cap) begin
          cap[thread][resource] = share.minimum;
        end
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      rob_minimum_o[thread] = minimum[thread][ResRob];
    end
  end

  // Occupancy with the R2 group, before the R1 group is known
  wide_t [NumThreads-1:0][NumResources-1:0] held;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic r2_here;
      r2_here = r2_valid_q && r2_thread_q == ThreadW'(thread);
      held[thread][ResRob] = wide_t'(rows_held[thread]) * wide_t'(RowUnits) +
          ((r2_here && r2_new_row) ? wide_t'(RowUnits) : '0);
      held[thread][ResIq0] = wide_t'(queue_count_i[thread][QueueIq0]) +
          (r2_here ? wide_t'(r2_queue_q[QueueIq0]) : '0);
      held[thread][ResIq1] = wide_t'(queue_count_i[thread][QueueIq1]) +
          (r2_here ? wide_t'(r2_queue_q[QueueIq1]) : '0);
      held[thread][ResMq] = wide_t'(queue_count_i[thread][QueueMq]) +
          (r2_here ? wide_t'(r2_queue_q[QueueMq]) : '0);
      held[thread][ResFq] = wide_t'(queue_count_i[thread][QueueFq]) +
          (r2_here ? wide_t'(r2_queue_q[QueueFq]) : '0);

      // Register counts already hold the R2 group, allocated in its R1
      held[thread][ResIntReg] = wide_t'(int_regs_i[thread]);
      held[thread][ResFpReg] = wide_t'(fp_regs_i[thread]);
    end
  end

  // Units each running thread keeps from the pool, and the shortfall below its minimum
  wide_t [NumThreads-1:0][NumResources-1:0] kept;
  wide_t [NumResources-1:0] kept_total;
  room_t [NumThreads-1:0][NumResources-1:0] shortfall;

  always_comb begin
    kept_total = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int resource = 0; resource < NumResources; resource++) begin
        wide_t gap;
        gap = wide_t'(minimum[thread][resource]) - held[thread][resource];
        if (thread_state_i[thread] != ThreadRunning) begin
          gap = '0;
        end
        kept[thread][resource] = held[thread][resource] + ((gap > 0) ? gap : '0);
        shortfall[thread][resource] = saturate_room(gap);
        kept_total[resource] = kept_total[resource] + kept[thread][resource];
      end
    end
  end

  // Room under the cap and in the pool, before the R1 group is known
  room_t [NumThreads-1:0][NumResources-1:0] cap_room;
  room_t [NumThreads-1:0][NumResources-1:0] pool_room;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int resource = 0; resource < NumResources; resource++) begin
        wide_t others;
        others = kept_total[resource] - kept[thread][resource];
        cap_room[thread][resource] =
            saturate_room(wide_t'(cap[thread][resource]) - held[thread][resource]);
        pool_room[thread][resource] = saturate_room(
            wide_t'(resource_pool(resource_e'(resource))) - others - held[thread][resource]);
      end
    end
  end

  // Units the R1 group takes of each resource
  logic r1_new_row;
  room_t [NumResources-1:0] r1_take;

  assign r1_new_row = r1_valid_i && RobCountW'(r1_count_i) > RobCountW'(r2_room[r1_thread_i]);

  always_comb begin
    r1_take[ResRob] = r1_new_row ? room_t'(RowUnits) : '0;
    r1_take[ResIq0] = room_t'(r1_queue_i[QueueIq0]);
    r1_take[ResIq1] = room_t'(r1_queue_i[QueueIq1]);
    r1_take[ResMq] = room_t'(r1_queue_i[QueueMq]);
    r1_take[ResFq] = room_t'(r1_queue_i[QueueFq]);
    r1_take[ResIntReg] = room_t'(r1_int_i);
    r1_take[ResFpReg] = room_t'(r1_fp_i);
    if (!r1_valid_i) begin
      r1_take = '0;
    end
  end

  // Share allowance of the next cycle after the R1 group
  room_t [NumThreads-1:0][NumResources-1:0] share_room;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int resource = 0; resource < NumResources; resource++) begin
        room_t room;
        room_t growth;
        room   = room_min(cap_room[thread][resource], pool_room[thread][resource]);
        growth = '0;
        if (r1_thread_i == ThreadW'(thread)) begin
          room = (room > r1_take[resource]) ? room - r1_take[resource] : '0;
        end else begin
          // Another thread's group eats the pool only past that thread's own shortfall
          growth = (r1_take[resource] > shortfall[r1_thread_i][resource]) ?
              r1_take[resource] - shortfall[r1_thread_i][resource] : '0;
          room = room_min(
            cap_room[thread][resource],
            (pool_room[thread][resource] > growth) ? pool_room[thread][resource] - growth : '0
          );
        end
        share_room[thread][resource] = room;
      end
    end
  end

  // Combine the shares with the physical limits
  logic [RobRowW+1:0] rows_left;
  count_t [NumThreads-1:0] rob_allow_d;
  count_t [NumThreads-1:0] int_allow_d;
  count_t [NumThreads-1:0] fp_allow_d;
  count_t [NumThreads-1:0] store_allow_d;
  count_t [NumThreads-1:0][NumQueues-1:0] queue_allow_d;

  assign rows_left = r2_rows - (RobRowW + 2)'(r1_new_row);

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic r1_here;
      logic [RobBankW-1:0] tail_room;
      logic row_share;
      count_t store_take;
      count_t share_int;
      count_t share_fp;
      r1_here   = r1_valid_i && r1_thread_i == ThreadW'(thread);

      // Reorder buffer, a new row only within the share
      tail_room = r2_room[thread] - (r1_here ? RobBankW'(r1_count_i) : '0);
      row_share = share_room[thread][ResRob] >= room_t'(RowUnits);
      if (!rows_left[RobRowW+1] && rows_left != '0 && row_share) begin
        rob_allow_d[thread] = count_t'(Width);
      end else begin
        rob_allow_d[thread] = count_t'(tail_room);
      end
      rob_room_o[thread] = (!rows_left[RobRowW+1] && rows_left != '0 && row_share) ||
          tail_room != '0;

      // Free registers
      share_int = clamp_allow(left_t'(share_room[thread][ResIntReg]));
      share_fp = clamp_allow(left_t'(share_room[thread][ResFpReg]));
      int_allow_d[thread] = (int_free_next_i < share_int) ? int_free_next_i : share_int;
      fp_allow_d[thread] = (fp_free_next_i < share_fp) ? fp_free_next_i : share_fp;
      int_room_o[thread] = int_free_any_i && share_int != '0;
      fp_room_o[thread] = fp_free_any_i && share_fp != '0;

      // Issue queues
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        count_t physical;
        count_t share;
        count_t queue_take;
        queue_take = r1_valid_i ? r1_queue_i[queue_id] : count_t'(0);
        physical = clamp_allow(queue_left[queue_id] - left_t'(queue_take));
        share = clamp_allow(left_t'(share_room[thread][32'(ResIq0)+queue_id]));
        queue_allow_d[thread][queue_id] = (physical < share) ? physical : share;
        queue_room_o[thread][queue_id] = queue_allow_d[thread][queue_id] != '0;
      end

      // Store-queue credits
      store_take = r1_here ? r1_store_i : '0;
      store_allow_d[thread] = clamp_allow(store_left[thread] - left_t'(store_take));
      store_room_o[thread] = store_allow_d[thread] != '0;
    end
  end

  // Update store-queue indices
  logic r2_dispatch;
  sq_idx_t [NumThreads-1:0] sq_tail_d;
  sq_idx_t [NumThreads-1:0] sq_head_d;

  assign r2_dispatch = r2_valid_q && !flush_i[r2_thread_q].valid;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      sq_tail_d[thread] = sq_tail_q[thread];
      if (sq_rewind_i[thread].valid) begin
        sq_tail_d[thread] = sq_rewind_i[thread].sq_idx;
      end else if (r2_dispatch && r2_thread_q == ThreadW'(thread)) begin
        sq_tail_d[thread] = sq_tail_q[thread] + SqIdxW'(r2_store_q);
      end
      sq_head_d[thread] = sq_head_q[thread] + SqIdxW'(sq_release_i[thread]);
    end
  end

  assign sq_tail_o = sq_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r2_thread_q <= '0;
      r2_count_q <= '0;
      r2_store_q <= '0;
      r2_queue_q <= '0;
      sq_tail_q <= '0;
      sq_head_q <= '0;
      rob_allow_o <= '0;
      int_allow_o <= '0;
      fp_allow_o <= '0;
      store_allow_o <= '0;
      queue_allow_o <= '0;
    end else begin
      r2_valid_q <= r1_valid_i;
      r2_thread_q <= r1_thread_i;
      r2_count_q <= r1_count_i;
      r2_store_q <= r1_store_i;
      // Zero an idle R2 here, off the allowance path, because the free entries subtract it ungated
      r2_queue_q <= r1_valid_i ? r1_queue_i : '0;
      sq_tail_q <= sq_tail_d;
      sq_head_q <= sq_head_d;
      rob_allow_o <= rob_allow_d;
      int_allow_o <= int_allow_d;
      fp_allow_o <= fp_allow_d;
      store_allow_o <= store_allow_d;
      queue_allow_o <= queue_allow_d;
    end
  end

  // Assertions
  `YSMT_ASSERT(IdleR2QueueZero, !r2_valid_q |-> r2_queue_q == '0)

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_check
    `YSMT_ASSERT(StoresWithinQueue,
                 sq_idx_t'(sq_tail_q[thread] - sq_head_q[thread]) <= sq_idx_t'(SqEntries))
    `YSMT_ASSERT(RowsWithinRob, rows_held[thread] <= (RobRowW + 1)'(RobRows))

    // A group never takes a unit past the cap its allowance was computed with
    for (genvar resource = 0; resource < NumResources; resource++) begin : gen_resource_check
      `YSMT_ASSERT(TakeWithinCap,
                   r1_thread_i == ThreadW'(thread) && r1_take[resource] != '0 |->
                   held[thread][resource] + wide_t'(r1_take[resource]) <=
                   wide_t'($past(
                       cap[thread][resource]
                   )))
    end
  end

endmodule
