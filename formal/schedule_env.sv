// Formal environment of one issue queue

module schedule_env
  import ysmt_pkg::*;
#(
    parameter queue_e Queue = QueueMq,
    parameter int unsigned Entries = 6,
    localparam int unsigned NumPorts = (Queue == QueueFq) ? 1 : 2,
    localparam port_e FirstPort = queue_first_port(Queue)
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input dispatch_t                         dispatch_i,
    input rob_idx_t     [         Width-1:0] rob_idx_i,
    input wakeup_t      [NumWakeupBuses-1:0] wakeup_i,
    input flush_t       [    NumThreads-1:0] flush_i,
    input logic         [    NumThreads-1:0] div_idle_i,
    input load_status_t                      load_status_i,
    input logic         [              15:0] replay_threshold_i,
    input logic         [              15:0] replay_decay_i,

    // First cycle, in which the design is reset
    output logic init_o
);

  rob_alloc_t rob_alloc;
  seq_t [NumThreads-1:0] next_seq_q;
  seq_t [NumThreads-1:0] next_seq_d;
  issue_t [NumPorts-1:0] queue_select;
  wakeup_t [NumPorts-1:0] queue_wake;
  issue_t [NumIssuePorts-1:0] select;
  poison_t [NumIssuePorts-1:0] select_poison;
  issue_t [NumIssuePorts-1:0] issue;
  logic [NumIssuePorts-1:0] dropped;
  replay_apply_t replay_apply;
  poison_t [NumThreads-1:0] poison_mask;
  poison_t load_poison;
  logic [NumThreads-1:0][31:0] replayed_count;
  logic [NumThreads-1:0] replay_throttled;
  logic [NumPorts-1:0][QueueCountW-1:0] port_load;
  logic [NumThreads-1:0][QueueCountW-1:0] thread_count;
  logic [QueueCountW-1:0] queue_free;
  logic init_q = 1'b1;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign init_o = init_q;

  assume_reset :
  assume property (@(posedge clk_i) rst_ni == !init_q);

  // Number the slots of every group in program order
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      rob_alloc.seq[slot] = next_seq_q[dispatch_i.thread] + seq_t'(slot);
      rob_alloc.rob_idx[slot] = rob_idx_i[slot];
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      next_seq_d[thread] = next_seq_q[thread];
      if (flush_i[thread].valid) begin
        next_seq_d[thread] = flush_i[thread].boundary;
      end else if (dispatch_i.valid && dispatch_i.thread == thread_t'(thread)) begin
        for (int slot = 0; slot < Width; slot++) begin
          next_seq_d[thread] = next_seq_d[thread] + seq_t'(dispatch_i.slot[slot].valid);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
    end else begin
      next_seq_q <= next_seq_d;
    end
  end

  // Design under test
  ysmt_issue_queue #(
      .Queue  (Queue),
      .Entries(Entries)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dispatch_i    (dispatch_i),
      .rob_alloc_i   (rob_alloc),
      .wakeup_i      (wakeup_i),
      .flush_i       (flush_i),
      .div_idle_i    (div_idle_i),
      .poison_mask_i (poison_mask),
      .replay_apply_i(replay_apply),
      .select_o      (queue_select),
      .wake_o        (queue_wake),
      .port_load_o   (port_load),
      .thread_count_o(thread_count),
      .free_o        (queue_free)
  );

  // Issue registers of the queue's ports, the other ports idle
  always_comb begin
    select = '0;
    select_poison = '0;
    for (int port = 0; port < NumPorts; port++) begin
      select[int'(FirstPort)+port] = queue_select[port];
      select_poison[int'(FirstPort)+port] = queue_wake[port].poison;
    end
  end

  ysmt_issue_stage u_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .select_i       (select),
      .select_poison_i(select_poison),
      .flush_i        (flush_i),
      .replay_apply_i (replay_apply),
      .issue_o        (issue),
      .dropped_o      (dropped)
  );

  ysmt_replay u_replay (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_i           (issue),
      .dropped_i         (dropped),
      .flush_i           (flush_i),
      .load_status_i     (load_status_i),
      .replay_threshold_i(replay_threshold_i),
      .replay_decay_i    (replay_decay_i),
      .load_poison_o     (load_poison),
      .apply_o           (replay_apply),
      .poison_mask_o     (poison_mask),
      .replayed_count_o  (replayed_count),
      .throttled_o       (replay_throttled)
  );

  // Rename contract: no group of a thread flushed in the same cycle
  assume_no_flushed_dispatch :
  assume property (@(posedge clk_i) !dispatch_i.valid || !flush_i[dispatch_i.thread].valid);

  // Rename contract: slots fill from slot 0 and never exceed the queue credits
  logic slots_in_order;
  always_comb begin
    slots_in_order = 1'b1;
    for (int slot = 1; slot < Width; slot++) begin
      if (dispatch_i.slot[slot].valid && !dispatch_i.slot[slot-1].valid) begin
        slots_in_order = 1'b0;
      end
    end
  end

  assume_slots_in_order :
  assume property (@(posedge clk_i) slots_in_order);
  assume_credits :
  assume property (@(posedge clk_i) $countones(u_queue.slot_here) <= int'(queue_free));

  // Rename contract: loads and stores are bound to their own ports
  logic classes_match;
  always_comb begin
    classes_match = 1'b1;
    for (int slot = 0; slot < Width; slot++) begin
      if (u_queue.slot_here[slot]) begin
        unique case (dispatch_i.slot[slot].port)
          PortLoad:
          classes_match &= dispatch_i.slot[slot].uop_class == UopLoad
              && dispatch_i.slot[slot].dst_class != RegNone;
          PortStore:
          classes_match &= dispatch_i.slot[slot].uop_class == UopStore
              && dispatch_i.slot[slot].dst_class == RegNone;
          PortMdu: classes_match &= dispatch_i.slot[slot].uop_class inside {UopMul, UopDiv};
          PortFp: classes_match &= dispatch_i.slot[slot].uop_class == UopFp;
          default: classes_match &= dispatch_i.slot[slot].uop_class inside {UopAlu, UopBranch};
        endcase
      end
    end
  end

  assume_classes_match :
  assume property (@(posedge clk_i) classes_match);

  // ROB contract: a thread never has more than RobEntries micro-ops in flight
  logic window_free;
  always_comb begin
    window_free = 1'b1;
    for (int entry = 0; entry < Entries; entry++) begin
      if (dispatch_i.valid && u_queue.valid_q[entry]
          && u_queue.entry_q[entry].thread == dispatch_i.thread
          && seq_t'(next_seq_q[dispatch_i.thread] - u_queue.entry_q[entry].seq)
             > seq_t'(RobEntries - Width)) begin
        window_free = 1'b0;
      end
    end
  end

  assume_rob_window :
  assume property (@(posedge clk_i) !dispatch_i.valid || window_free);

  // LSU contract: a status in S+4 for exactly the loads presented in S+1
  localparam int unsigned LastRecord = LoadStatusDelay - 1;

  assume_status_for_load :
  assume property (@(posedge clk_i) load_status_i.valid == u_replay.record_q[LastRecord].presented);
  assume_status_names_load :
  assume property (@(posedge clk_i)
      !load_status_i.valid || (load_status_i.thread == u_replay.record_q[LastRecord].thread
      && load_status_i.seq == u_replay.record_q[LastRecord].seq
      && load_status_i.status inside {LoadHit, LoadMiss, LoadConflict}));

  // Helper invariants for the induction proofs
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    thread_t thread;
    seq_t age;
    assign thread = u_queue.entry_q[entry].thread;
    assign age = next_seq_q[thread] - u_queue.entry_q[entry].seq;

    helper_thread_mask :
    assert property (@(posedge clk_i)
        init_q || !u_queue.valid_q[entry]
        || u_queue.thread_q[entry] == thread_mask_t'(1) << thread);
    helper_seq_window :
    assert property (@(posedge clk_i)
        init_q || !u_queue.valid_q[entry]
        || (age != '0 && age <= seq_t'(RobEntries)));

    for (genvar other = 0; other < Entries; other++) begin : gen_other
      if (other != entry) begin : gen_pair
        logic both;
        logic same;
        assign both = u_queue.valid_q[entry] && u_queue.valid_q[other];
        assign same = u_queue.entry_q[entry].thread == u_queue.entry_q[other].thread;
        helper_age_order :
        assert property (@(posedge clk_i)
            init_q || !both || (same ? u_queue.older_q[entry][other] != u_queue.older_q[other][entry]
                                     : !u_queue.older_q[entry][other]));
      end
    end
  end

  helper_free_count :
  assert property (@(posedge clk_i) init_q || int'(queue_free) == Entries - $countones(
      u_queue.valid_q
  ));

endmodule
