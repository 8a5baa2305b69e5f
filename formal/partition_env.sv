// Formal environment of the share partition

module partition_env
  import ysmt_pkg::*;
#(
    // Hold the mode and the shares from reset on, or let them change in every cycle
    parameter bit SharesHeld = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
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
    input logic           [NumThreads-1:0][      PregW:0]                  fp_release_i,

    output logic init_o
);

  localparam int unsigned Pools = NumQueues + 2;

  logic init_q = 1'b1;
  logic mode_static_q;
  thread_shares_t [NumThreads-1:0] shares_q;

  // Occupancy of every thread
  logic [NumThreads-1:0][NumQueues-1:0][QueueCountW-1:0] queue_count_q;
  logic [NumThreads-1:0][NumQueues-1:0][QueueCountW-1:0] queue_count_d;
  logic [NumQueues-1:0][QueueCountW-1:0] queue_free;
  logic [NumThreads-1:0][PregW:0] int_regs_q;
  logic [NumThreads-1:0][PregW:0] int_regs_d;
  logic [NumThreads-1:0][PregW:0] fp_regs_q;
  logic [NumThreads-1:0][PregW:0] fp_regs_d;
  count_t int_free_next;
  count_t fp_free_next;
  logic int_free_any;
  logic fp_free_any;

  // Allowances
  count_t [NumThreads-1:0] rob_allow;
  count_t [NumThreads-1:0] int_allow;
  count_t [NumThreads-1:0] fp_allow;
  count_t [NumThreads-1:0] store_allow;
  count_t [NumThreads-1:0][NumQueues-1:0] queue_allow;
  logic [NumThreads-1:0] rob_room;
  logic [NumThreads-1:0] int_room;
  logic [NumThreads-1:0] fp_room;
  logic [NumThreads-1:0] store_room;
  logic [NumThreads-1:0][NumQueues-1:0] queue_room;
  sq_idx_t [NumThreads-1:0] sq_tail;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign init_o = init_q;

  assume_reset :
  assume property (@(posedge clk_i) rst_ni == !init_q);

  // Keep the mode and the shares of the last cycle
  always_ff @(posedge clk_i) begin
    mode_static_q <= mode_static_i;
    shares_q <= shares_i;
  end

  if (SharesHeld) begin : gen_held
    assume_mode_held :
    assume property (@(posedge clk_i) init_q || mode_static_i == mode_static_q);
    assume_shares_held :
    assume property (@(posedge clk_i) init_q || shares_i == shares_q);
  end

  // Share register rules: minimum within cap, cap within pool, minimums within pool
  logic shares_legal;
  always_comb begin
    shares_legal = 1'b1;
    for (int resource = 0; resource < NumResources; resource++) begin
      int unsigned minimums;
      minimums = 0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        share_t share;
        share = shares_i[thread][resource];
        minimums += int'(share.minimum);
        if (share.minimum > share.cap || share.cap > resource_pool(resource_e'(resource))) begin
          shares_legal = 1'b0;
        end
      end
      if (minimums > int'(resource_pool(resource_e'(resource)))) begin
        shares_legal = 1'b0;
      end
    end
  end

  assume_shares_legal :
  assume property (@(posedge clk_i) shares_legal);

  // Take the R2 group into its queues unless its thread is flushed, free any held entries
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic written;
      written = u_partition.r2_valid_q && u_partition.r2_thread_q == thread_t'(thread)
             && !flush_i[thread].valid;
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        queue_count_d[thread][queue_id] = queue_count_q[thread][queue_id]
            - queue_release_i[thread][queue_id]
            + (written ? QueueCountW'(u_partition.r2_queue_q[queue_id]) : '0);
      end
    end
  end

  always_comb begin
    for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
      queue_free[queue_id] = QueueCountW'(resource_pool(resource_e'(int'(ResIq0) + queue_id)));
      for (int thread = 0; thread < NumThreads; thread++) begin
        queue_free[queue_id] = queue_free[queue_id] - queue_count_q[thread][queue_id];
      end
    end
  end

  // Take registers in R1, free any held registers
  always_comb begin
    logic [PregW+1:0] int_held;
    logic [PregW+1:0] fp_held;
    int_held = '0;
    fp_held  = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic taken;
      taken = r1_valid_i && r1_thread_i == thread_t'(thread);
      int_regs_d[thread] = int_regs_q[thread] - int_release_i[thread]
          + (taken ? (PregW + 1)'(r1_int_i) : '0);
      fp_regs_d[thread] = fp_regs_q[thread] - fp_release_i[thread]
          + (taken ? (PregW + 1)'(r1_fp_i) : '0);
      int_held += (PregW + 2)'(int_regs_d[thread]);
      fp_held += (PregW + 2)'(fp_regs_d[thread]);
    end

    // The free lists hand out every free register
    int_free_any = int_held < (PregW + 2)'(IntSpare);
    fp_free_any = fp_held < (PregW + 2)'(FpSpare);
    int_free_next = !int_free_any ? '0
        : ((PregW + 2)'(IntSpare) - int_held > (PregW + 2)'(Width)) ? count_t'(Width)
        : count_t'((PregW + 2)'(IntSpare) - int_held);
    fp_free_next = !fp_free_any ? '0
        : ((PregW + 2)'(FpSpare) - fp_held > (PregW + 2)'(Width)) ? count_t'(Width)
        : count_t'((PregW + 2)'(FpSpare) - fp_held);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      int_regs_q <= '0;
      fp_regs_q <= '0;
    end else begin
      queue_count_q <= queue_count_d;
      int_regs_q <= int_regs_d;
      fp_regs_q <= fp_regs_d;
    end
  end

  // Releases free only what is held
  logic releases_held;
  always_comb begin
    releases_held = 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        if (queue_release_i[thread][queue_id] > queue_count_q[thread][queue_id]) begin
          releases_held = 1'b0;
        end
      end
      if (int_release_i[thread] > int_regs_q[thread] || fp_release_i[thread] > fp_regs_q[thread]) begin
        releases_held = 1'b0;
      end
    end
  end

  assume_releases_held :
  assume property (@(posedge clk_i) releases_held);

  // Rename contract: a running thread's group stays within its allowances
  logic group_allowed;
  always_comb begin
    int unsigned queued;
    queued = 0;
    for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
      queued += int'(r1_queue_i[queue_id]);
    end
    group_allowed = thread_state_i[r1_thread_i] == ThreadRunning
        && r1_count_i != '0 && r1_count_i <= count_t'(Width) && queued <= int'(r1_count_i)
        && r1_int_i <= r1_count_i && r1_fp_i <= r1_count_i && r1_store_i <= r1_count_i
        && r1_int_i <= int_allow[r1_thread_i] && r1_fp_i <= fp_allow[r1_thread_i];
    for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
      if (r1_queue_i[queue_id] > queue_allow[r1_thread_i][queue_id]) begin
        group_allowed = 1'b0;
      end
    end
  end

  assume_group_allowed :
  assume property (@(posedge clk_i) !r1_valid_i || group_allowed);

  // Design under test
  ysmt_partition u_partition (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mode_static_i   (mode_static_i),
      .shares_i        (shares_i),
      .thread_state_i  (thread_state_i),
      .miss_throttled_i(miss_throttled_i),
      .rob_count_i     (rob_count_i),
      .rob_free_rows_i (rob_free_rows_i),
      .rob_tail_room_i (rob_tail_room_i),
      .queue_free_i    (queue_free),
      .queue_count_i   (queue_count_q),
      .int_regs_i      (int_regs_q),
      .fp_regs_i       (fp_regs_q),
      .int_free_next_i (int_free_next),
      .fp_free_next_i  (fp_free_next),
      .int_free_any_i  (int_free_any),
      .fp_free_any_i   (fp_free_any),
      .flush_i         (flush_i),
      .sq_rewind_i     (sq_rewind_i),
      .sq_release_i    (sq_release_i),
      .r1_valid_i      (r1_valid_i),
      .r1_thread_i     (r1_thread_i),
      .r1_count_i      (r1_count_i),
      .r1_int_i        (r1_int_i),
      .r1_fp_i         (r1_fp_i),
      .r1_store_i      (r1_store_i),
      .r1_queue_i      (r1_queue_i),
      .rob_allow_o     (rob_allow),
      .int_allow_o     (int_allow),
      .fp_allow_o      (fp_allow),
      .store_allow_o   (store_allow),
      .queue_allow_o   (queue_allow),
      .rob_room_o      (rob_room),
      .int_room_o      (int_room),
      .fp_room_o       (fp_room),
      .store_room_o    (store_room),
      .queue_room_o    (queue_room),
      .sq_tail_o       (sq_tail),
      .rob_minimum_o   ()
  );

  // Occupancy of every thread and pool with the groups in R2 and R1, and its share
  logic [NumThreads-1:0][Pools-1:0][PregW+1:0] occupancy;
  share_count_t [NumThreads-1:0][Pools-1:0] minimum;
  share_count_t [NumThreads-1:0][Pools-1:0] cap;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic r2_here;
      logic r1_here;
      r2_here = u_partition.r2_valid_q && u_partition.r2_thread_q == thread_t'(thread);
      r1_here = r1_valid_i && r1_thread_i == thread_t'(thread);
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        occupancy[thread][queue_id] = (PregW + 2)'(queue_count_q[thread][queue_id])
            + (r2_here ? (PregW + 2)'(u_partition.r2_queue_q[queue_id]) : '0)
            + (r1_here ? (PregW + 2)'(r1_queue_i[queue_id]) : '0);
      end
      occupancy[thread][NumQueues] = (PregW + 2)'(int_regs_q[thread])
          + (r1_here ? (PregW + 2)'(r1_int_i) : '0);
      occupancy[thread][NumQueues+1] = (PregW + 2)'(fp_regs_q[thread])
          + (r1_here ? (PregW + 2)'(r1_fp_i) : '0);
      for (int pool = 0; pool < Pools; pool++) begin
        resource_e resource;
        share_t share;
        resource = resource_e'(int'(ResIq0) + pool);
        share = mode_static_i ? share_static(resource) : shares_i[thread][resource];
        minimum[thread][pool] = share.minimum;
        cap[thread][pool] = share.cap;
      end
    end
  end

  // Helper invariant for the induction proofs: an empty R2 stage holds zero counts
  helper_idle_r2 :
  assert property (@(posedge clk_i)
      init_q || u_partition.r2_valid_q || u_partition.r2_queue_q == '0);

endmodule
