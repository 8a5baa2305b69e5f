// Schedule cluster directed testbench

`timescale 1ns / 1ps

module tb_schedule;
  import ysmt_pkg::*;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  dispatch_t dispatch;
  rob_alloc_t rob_alloc;
  flush_t [NumThreads-1:0] flush;
  logic [NumThreads-1:0] div_idle;
  cpl_t [NumCplPorts-1:0] cpl;
  load_status_t load_status;
  issue_t [NumIssuePorts-1:0] issue;
  wakeup_t [NumWakeupBuses-1:0] wakeup;
  logic [NumQueues-1:0][QueueCountW-1:0] queue_free;
  logic [2:0][QueueCountW-1:0] alu_port_load;
  logic [NumThreads-1:0][NumQueues-1:0][QueueCountW-1:0] queue_count;
  logic [15:0] replay_threshold;
  logic [15:0] replay_decay;
  replay_apply_t replay_apply;
  logic [NumThreads-1:0][31:0] replayed_count;
  logic [NumThreads-1:0] replay_throttled;

  ysmt_schedule dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .dispatch_i        (dispatch),
      .rob_alloc_i       (rob_alloc),
      .flush_i           (flush),
      .div_idle_i        (div_idle),
      .cpl_i             (cpl),
      .load_status_i     (load_status),
      .replay_threshold_i(replay_threshold),
      .replay_decay_i    (replay_decay),
      .issue_o           (issue),
      .wakeup_o          (wakeup),
      .queue_free_o      (queue_free),
      .alu_port_load_o   (alu_port_load),
      .queue_count_o     (queue_count),
      .replay_apply_o    (replay_apply),
      .replayed_count_o  (replayed_count),
      .replay_throttled_o(replay_throttled)
  );

  always #5 clk = ~clk;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_ni = 1'b0;

  int cycle;
  int passed;
  int failed;
  int errors;
  int seq_next[NumThreads];

  // First cycle in which each bus and port showed a given tag
  int bus_seen[NumWakeupBuses];
  int issue_seen[NumIssuePorts];
  preg_t watch_tag;
  int issued_at[int];

  always @(posedge clk) begin
    if (rst_ni) begin
      for (int b = 0; b < NumWakeupBuses; b++) begin
        if (wakeup[b].valid && wakeup[b].tag == watch_tag && bus_seen[b] < 0) bus_seen[b] = cycle;
      end
      for (int p = 0; p < NumIssuePorts; p++) begin
        if (issue[p].valid && issue[p].uop.dst == watch_tag && issue_seen[p] < 0) begin
          issue_seen[p] = cycle;
        end
        if (issue[p].valid && !issued_at.exists(int'(issue[p].uop.dst))) begin
          issued_at[int'(issue[p].uop.dst)] = cycle;
        end
      end
      cycle <= cycle + 1;
    end
  end

  function automatic void clear_watch(preg_t tag);
    watch_tag = tag;
    foreach (bus_seen[b]) bus_seen[b] = -1;
    foreach (issue_seen[p]) issue_seen[p] = -1;
    issued_at.delete();
  endfunction

  function automatic void expect_equal(string what, int seen, int expected);
    if (seen != expected) begin
      errors++;
      $display("  MISMATCH %s: expected %0d seen %0d", what, expected, seen);
    end
  endfunction

  // Drive one micro-op for one cycle from the falling edge, return its dispatch cycle
  task automatic dispatch_one(int thread, port_e port, uop_class_e uop_class, reg_class_e dst_class,
                              preg_t dst, reg_class_e src_class, preg_t src, bit src_ready,
                              output int at);
    dispatch = '0;
    rob_alloc = '0;
    dispatch.valid = 1'b1;
    dispatch.thread = thread_t'(thread);
    dispatch.slot[0].valid = 1'b1;
    dispatch.slot[0].port = port;
    dispatch.slot[0].uop_class = uop_class;
    dispatch.slot[0].dst_class = dst_class;
    dispatch.slot[0].dst = dst;
    dispatch.slot[0].src1_class = src_class;
    dispatch.slot[0].src1 = src;
    dispatch.slot[0].src1_ready = src_ready;
    dispatch.slot[0].src2_class = RegNone;
    dispatch.slot[0].src2_ready = 1'b1;
    rob_alloc.seq[0] = seq_t'(seq_next[thread]);
    seq_next[thread]++;
    at = cycle;
    @(negedge clk);
    dispatch = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic finish_case(string name);
    idle(12);
    if (errors == 0) begin
      passed++;
      $display("  %s: PASS", name);
    end else begin
      failed++;
      $display("  %s: FAIL", name);
    end
    errors = 0;
  endtask

  // Check that a producer on a port wakes its bus at the stated latency
  task automatic latency_case(port_e port, uop_class_e uop_class, reg_class_e dst_class, bus_e bus,
                              int latency);
    int at;
    clear_watch(preg_t'(8'h40 + int'(port)));
    dispatch_one(0, port, uop_class, dst_class, watch_tag, RegNone, '0, 1'b1, at);
    idle(8);
    expect_equal($sformatf("%s issue cycle", port.name()), issue_seen[port], at + 2);
    expect_equal($sformatf("%s bus cycle", bus.name()), bus_seen[bus], at + 1 + latency);
    finish_case($sformatf("latency %s", port.name()));
  endtask

  // Flush the producer at a given cycle after select and check that nothing wakes
  task automatic killed_wakeup_case(port_e port, uop_class_e uop_class, bus_e bus,
                                    int flush_offset);
    int at;
    clear_watch(preg_t'(8'h60 + int'(port)));
    dispatch_one(1, port, uop_class, RegInt, watch_tag, RegNone, '0, 1'b1, at);
    // Select is in at + 1
    while (cycle < at + 1 + flush_offset) @(negedge clk);
    flush[1].valid = 1'b1;
    flush[1].boundary = seq_t'(seq_next[1] - 1);
    @(negedge clk);
    flush = '0;
    seq_next[1]--;
    idle(8);
    expect_equal($sformatf("%s bus after a flush in S+%0d", bus.name(), flush_offset),
                 bus_seen[bus], -1);
    expect_equal($sformatf("%s issue after a flush in S+%0d", port.name(), flush_offset),
                 issue_seen[port], flush_offset >= 2 ? at + 2 : -1);
    finish_case($sformatf("killed %s wakeup, flush in S+%0d", bus.name(), flush_offset));
  endtask

  // Drive a late divide completion for one cycle
  task automatic complete_divide(int thread, preg_t dst, output int at);
    cpl = '0;
    cpl[CplDiv].valid = 1'b1;
    cpl[CplDiv].thread = thread_t'(thread);
    cpl[CplDiv].seq = seq_t'(seq_next[thread]);
    cpl[CplDiv].dst_class = RegInt;
    cpl[CplDiv].dst = dst;
    at = cycle;
    @(negedge clk);
    cpl = '0;
  endtask

  // Check that a dependent ALU micro-op in the other integer queue issues back to back
  task automatic back_to_back_case();
    int at;
    int woken;
    clear_watch(preg_t'(8'h21));
    dispatch_one(NumThreads - 1, PortAlu0, UopAlu, RegInt, preg_t'(8'h21), RegInt, preg_t'(8'h20),
                 1'b0, at);
    dispatch_one(NumThreads - 1, PortAlu1, UopAlu, RegInt, preg_t'(8'h22), RegInt, preg_t'(8'h21),
                 1'b0, at);
    idle(2);
    complete_divide(NumThreads - 1, preg_t'(8'h20), woken);
    idle(6);
    expect_equal("ALU0 producer issue", issued_at.exists(8'h21) ? issued_at[8'h21] : -1, woken + 3);
    expect_equal("ALU1 consumer issue", issued_at.exists(8'h22) ? issued_at[8'h22] : -1, woken + 4);
    finish_case("back to back across queues");
  endtask

  // Check that a chain of late results reaches its consumer while other threads load the port
  // The other threads wake on the refill bus in the cycle the remainder's result wakes the add,
  // so the add competes with four ready entries of every other thread for ALU0.
  task automatic late_chain_case();
    int at;
    int woken;
    int seen;
    clear_watch(preg_t'(8'h52));
    dispatch_one(0, PortMdu, UopDiv, RegInt, preg_t'(8'h51), RegInt, preg_t'(8'h50), 1'b0, at);
    dispatch_one(0, PortAlu0, UopAlu, RegInt, preg_t'(8'h52), RegInt, preg_t'(8'h51), 1'b0, at);
    for (int thread = 1; thread < NumThreads; thread++) begin
      for (int count = 0; count < 4; count++) begin
        dispatch_one(thread, PortAlu0, UopAlu, RegInt, preg_t'(8'h80 + 4 * thread + count), RegInt,
                     preg_t'(8'h70), 1'b0, at);
      end
    end
    idle(2);

    // Wake the remainder from its divide
    complete_divide(0, preg_t'(8'h50), woken);
    idle(4);
    expect_equal("remainder issue", issued_at.exists(8'h51) ? issued_at[8'h51] : -1, woken + 3);

    // Complete the remainder and release the other threads together
    cpl = '0;
    cpl[CplDiv].valid = 1'b1;
    cpl[CplDiv].thread = '0;
    cpl[CplDiv].dst_class = RegInt;
    cpl[CplDiv].dst = preg_t'(8'h51);
    cpl[CplRefill].valid = 1'b1;
    cpl[CplRefill].thread = thread_t'(NumThreads - 1);
    cpl[CplRefill].dst_class = RegInt;
    cpl[CplRefill].dst = preg_t'(8'h70);
    woken = cycle;
    @(negedge clk);
    cpl = '0;
    idle(4 * NumThreads + 4);
    seen = issued_at.exists(8'h52) ? issued_at[8'h52] : -1;
    if (seen < woken + 3 || seen > woken + 2 + NumThreads) begin
      errors++;
      $display("  MISMATCH add issue: expected %0d to %0d seen %0d", woken + 3,
               woken + 2 + NumThreads, seen);
    end
    finish_case("late result chain under port contention");
  endtask

  // Check the late divide bus and its flush
  task automatic late_case(bit killed);
    int at;
    clear_watch(preg_t'(8'h33));
    complete_divide(NumThreads - 1, watch_tag, at);
    if (killed) begin
      flush[NumThreads-1].valid = 1'b1;
      flush[NumThreads-1].boundary = seq_t'(seq_next[NumThreads-1]);
    end
    @(negedge clk);
    flush = '0;
    idle(4);
    expect_equal("DIV bus cycle", bus_seen[BusDiv], killed ? -1 : at + 1);
    finish_case(killed ? "late divide wakeup flushed in c+1" : "late divide wakeup");
  endtask

  // Replay checks
  localparam int RefillDelay = 3;
  localparam int MaxSettle = 40;

  typedef struct {
    int         thread;
    port_e      port;
    uop_class_e uop_class;
    reg_class_e dst_class;
    preg_t      dst;
    reg_class_e src1_class;
    preg_t      src1;
    reg_class_e src2_class;
    preg_t      src2;
  } op_desc_t;

  typedef struct {
    int    cycle;
    int    port;
    int    thread;
    seq_t  seq;
    preg_t dst;
  } issue_event_t;

  typedef struct {
    int      cycle;
    int      bus;
    preg_t   tag;
    poison_t poison;
  } bus_event_t;

  typedef struct {
    int           due;
    int           thread;
    seq_t         seq;
    rob_idx_t     rob_idx;
    load_status_e status;
    reg_class_e   dst_class;
    preg_t        dst;
    bit           killed;
  } lsu_event_t;

  issue_event_t issue_log[$];
  int no_cycles[$];
  bus_event_t bus_log[$];
  replay_apply_t apply_log[int];
  int free_log[int][NumQueues];
  bit throttled_log[int][NumThreads];

  // Rename's view of the registers: ready and poison bits
  bit busy_ready[2][256];
  poison_t busy_poison[2][256];

  // LSU model: status in S+4 of every presented load, refill after a miss
  // Status of the first presentation of a load, later ones hit
  load_status_e load_plan[int];
  lsu_event_t lsu_status_q[$];
  lsu_event_t lsu_refill_q[$];

  int covers[string];

  function automatic void count_cover(string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
  endfunction

  // Print the cover counts and fail the run when one is never reached
  task automatic check_covers();
    string names[$];
    string line = "  covers:";
    names = '{
        "apply LoadHit",
        "apply LoadMiss",
        "apply LoadConflict",
        "poisoned load bus",
        "poisoned ALU bus",
        "refill wakeup",
        "throttled cycle",
        "status of a killed load"
    };
    foreach (names[i]) begin
      int count = covers.exists(names[i]) ? covers[names[i]] : 0;
      line = {line, $sformatf(" %s %0d,", names[i], count)};
      if (count == 0) begin
        errors++;
        $display("  MISMATCH cover %s never reached", names[i]);
      end
    end
    $display("%s", line.substr(0, line.len() - 2));
    finish_case("replay cover counts");
  endtask

  function automatic int cls_index(reg_class_e rclass);
    return (rclass == RegFp) ? 1 : 0;
  endfunction

  function automatic int plan_key(int thread, seq_t seq);
    return thread * 1024 + int'(seq);
  endfunction

  function automatic poison_t bit_of(int at);
    return poison_t'(1 << (at % PoisonW));
  endfunction

  function automatic bit flush_kills(int thread, seq_t seq);
    return seq_killed(flush[thread], seq);
  endfunction

  // Record the outputs of the cycle that ends at this edge
  always @(posedge clk) begin
    if (rst_ni) begin
      for (int p = 0; p < NumIssuePorts; p++) begin
        if (issue[p].valid) begin
          issue_log.push_back('{cycle, p, int'(issue[p].uop.thread), issue[p].uop.seq,
                              issue[p].uop.dst});
        end
      end
      for (int b = 0; b < NumWakeupBuses; b++) begin
        if (wakeup[b].valid) begin
          bus_log.push_back('{cycle, b, wakeup[b].tag, wakeup[b].poison});
          if (b == BusLoad && wakeup[b].poison != '0) count_cover("poisoned load bus");
          if (b <= BusAlu1 && wakeup[b].poison != '0) count_cover("poisoned ALU bus");
          if (b == BusRefill) count_cover("refill wakeup");
        end
      end
      if (replay_apply.valid) begin
        apply_log[cycle] = replay_apply;
        count_cover($sformatf("apply %s", replay_apply.status.name()));
      end
      for (int t = 0; t < NumThreads; t++) if (replay_throttled[t]) count_cover("throttled cycle");
      for (int q = 0; q < NumQueues; q++) free_log[cycle][q] = int'(queue_free[q]);
      for (int t = 0; t < NumThreads; t++) throttled_log[cycle][t] = replay_throttled[t];

      // LSU receives a load in S+1 and answers in S+4, also for a load killed later
      if (issue[PortLoad].valid) begin
        lsu_event_t event_entry;
        int key;
        key = plan_key(int'(issue[PortLoad].uop.thread), issue[PortLoad].uop.seq);
        event_entry.due = cycle + LoadStatusDelay;
        event_entry.thread = int'(issue[PortLoad].uop.thread);
        event_entry.seq = issue[PortLoad].uop.seq;
        event_entry.rob_idx = issue[PortLoad].uop.rob_idx;
        event_entry.dst_class = issue[PortLoad].uop.dst_class;
        event_entry.dst = issue[PortLoad].uop.dst;
        event_entry.status = LoadHit;
        event_entry.killed = 1'b0;
        if (load_plan.exists(key)) begin
          event_entry.status = load_plan[key];
          load_plan.delete(key);
        end
        lsu_status_q.push_back(event_entry);
        if (event_entry.status == LoadMiss) begin
          event_entry.due = cycle + LoadStatusDelay + 1 + RefillDelay;
          lsu_refill_q.push_back(event_entry);
        end
      end

      // The LSU drops the refills of killed loads but still answers their status
      foreach (lsu_status_q[i]) begin
        if (flush_kills(lsu_status_q[i].thread, lsu_status_q[i].seq)) lsu_status_q[i].killed = 1'b1;
      end
      foreach (lsu_refill_q[i]) begin
        if (flush_kills(lsu_refill_q[i].thread, lsu_refill_q[i].seq)) lsu_refill_q[i].due = -1;
      end

      // Rename's busy tables: buses, then the applied status, then new destinations
      for (int b = 0; b < NumWakeupBuses; b++) begin
        if (wakeup[b].valid) begin
          busy_ready[cls_index(wakeup[b].rclass)][wakeup[b].tag]  = 1'b1;
          busy_poison[cls_index(wakeup[b].rclass)][wakeup[b].tag] = wakeup[b].poison;
        end
      end
      if (replay_apply.valid) begin
        for (int c = 0; c < 2; c++) begin
          for (int tag = 0; tag < 256; tag++) begin
            apply_to(busy_ready[c][tag], busy_poison[c][tag]);
          end
        end
      end
      if (dispatch.valid) begin
        for (int slot = 0; slot < Width; slot++) begin
          if (dispatch.slot[slot].valid && dispatch.slot[slot].dst_class != RegNone) begin
            busy_ready[cls_index(dispatch.slot[slot].dst_class)][dispatch.slot[slot].dst]  = 1'b0;
            busy_poison[cls_index(dispatch.slot[slot].dst_class)][dispatch.slot[slot].dst] = '0;
          end
        end
      end
    end
  end

  // Drive the LSU's statuses and refills a little after each falling edge
  bit refill_driven;
  always @(negedge clk) begin
    #1;
    load_status = '0;
    if (refill_driven) cpl[CplRefill] = '0;
    refill_driven = 1'b0;
    foreach (lsu_status_q[i]) begin
      if (lsu_status_q[i].due == cycle) begin
        load_status_t status;
        status.valid = 1'b1;
        status.thread = thread_t'(lsu_status_q[i].thread);
        status.seq = lsu_status_q[i].seq;
        status.status = lsu_status_q[i].status;
        load_status = status;
        if (flush_kills(
                lsu_status_q[i].thread, lsu_status_q[i].seq
            ) || lsu_status_q[i].killed) begin
          count_cover("status of a killed load");
        end
      end
    end
    foreach (lsu_refill_q[i]) begin
      if (lsu_refill_q[i].due == cycle && !flush_kills(
              lsu_refill_q[i].thread, lsu_refill_q[i].seq
          )) begin
        cpl_t refill;
        refill = '0;
        refill.valid = 1'b1;
        refill.thread = thread_t'(lsu_refill_q[i].thread);
        refill.seq = lsu_refill_q[i].seq;
        refill.rob_idx = lsu_refill_q[i].rob_idx;
        refill.dst_class = lsu_refill_q[i].dst_class;
        refill.dst = lsu_refill_q[i].dst;
        cpl[CplRefill] = refill;
        refill_driven = 1'b1;
      end
    end
  end

  // Apply the status shown on replay_apply_o to one register or source
  function automatic void apply_to(inout bit ready, inout poison_t poison);
    if (!replay_apply.valid) return;
    if (replay_apply.status == LoadHit) begin
      poison &= ~replay_apply.poison;
    end else if ((poison & replay_apply.poison) != '0) begin
      ready  = 1'b0;
      poison = '0;
    end
  endfunction

  // Read a source as rename does: busy table, buses and status of the same cycle
  function automatic void read_source(reg_class_e rclass, preg_t tag, output bit ready,
                                      output poison_t poison);
    ready  = 1'b1;
    poison = '0;
    if (rclass == RegNone) return;
    ready  = busy_ready[cls_index(rclass)][tag];
    poison = busy_poison[cls_index(rclass)][tag];
    for (int b = 0; b < NumWakeupBuses; b++) begin
      if (!ready && wakeup[b].valid && wakeup[b].rclass == rclass && wakeup[b].tag == tag) begin
        ready  = 1'b1;
        poison = wakeup[b].poison;
      end
    end
    apply_to(ready, poison);
  endfunction

  function automatic op_desc_t make_op(int thread, port_e port, uop_class_e uop_class,
                                       reg_class_e dst_class, preg_t dst, reg_class_e src1_class,
                                       preg_t src1);
    op_desc_t op;
    op.thread = thread;
    op.port = port;
    op.uop_class = uop_class;
    op.dst_class = dst_class;
    op.dst = dst;
    op.src1_class = src1_class;
    op.src1 = src1;
    op.src2_class = RegNone;
    op.src2 = '0;
    return op;
  endfunction

  // Dispatch a group of one thread in this cycle, with sources read as rename reads them
  task automatic send_group(op_desc_t ops[$], output seq_t seqs[$], output int at);
    #2;
    dispatch = '0;
    rob_alloc = '0;
    dispatch.valid = 1'b1;
    dispatch.thread = thread_t'(ops[0].thread);
    foreach (ops[i]) begin
      bit      ready;
      poison_t poison;
      seq_t    seq = seq_t'(seq_next[ops[i].thread]);
      dispatch.slot[i].valid = 1'b1;
      dispatch.slot[i].port = ops[i].port;
      dispatch.slot[i].uop_class = ops[i].uop_class;
      dispatch.slot[i].dst_class = ops[i].dst_class;
      dispatch.slot[i].dst = ops[i].dst;
      dispatch.slot[i].src1_class = ops[i].src1_class;
      dispatch.slot[i].src1 = ops[i].src1;
      read_source(ops[i].src1_class, ops[i].src1, ready, poison);
      for (int j = 0; j < i; j++) begin
        if (ops[j].dst_class == ops[i].src1_class && ops[j].dst == ops[i].src1
            && ops[i].src1_class != RegNone) begin
          ready  = 1'b0;
          poison = '0;
        end
      end
      dispatch.slot[i].src1_ready = ready;
      dispatch.slot[i].src1_poison = poison;
      dispatch.slot[i].src2_class = ops[i].src2_class;
      dispatch.slot[i].src2 = ops[i].src2;
      read_source(ops[i].src2_class, ops[i].src2, ready, poison);
      dispatch.slot[i].src2_ready = ready;
      dispatch.slot[i].src2_poison = poison;
      rob_alloc.seq[i] = seq;
      rob_alloc.rob_idx[i] = rob_idx_t'(int'(seq) + 64 * ops[i].thread);
      seqs.push_back(seq);
      seq_next[ops[i].thread]++;
    end
    at = cycle;
    @(negedge clk);
    dispatch  = '0;
    rob_alloc = '0;
  endtask

  task automatic send_one(op_desc_t op, output seq_t seq, output int at);
    op_desc_t ops[$];
    seq_t seqs[$];
    ops.push_back(op);
    send_group(ops, seqs, at);
    seq = seqs[0];
  endtask

  task automatic wait_until(int at);
    while (cycle < at) @(negedge clk);
  endtask

  // Broadcast a flush of one thread from this falling edge for one cycle
  task automatic send_flush(int thread, seq_t boundary);
    flush[thread].valid = 1'b1;
    flush[thread].boundary = boundary;
    @(negedge clk);
    flush = '0;
    seq_next[thread] = int'(boundary);
  endtask

  function automatic void clear_logs();
    issue_log.delete();
    bus_log.delete();
    apply_log.delete();
  endfunction

  // Cycles in which a destination was presented on a port
  function automatic void presented(preg_t dst, int port, output int cycles[$]);
    cycles.delete();
    foreach (issue_log[i]) begin
      if (issue_log[i].dst == dst && issue_log[i].port == port)
        cycles.push_back(issue_log[i].cycle);
    end
  endfunction

  function automatic string list_text(int cycles[$]);
    string text = "";
    foreach (cycles[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", cycles[i])};
    return (cycles.size() == 0) ? "none" : text;
  endfunction

  // Expect a destination presented on a port exactly in the listed cycles
  function automatic void expect_presented(string what, preg_t dst, port_e port, int expected[$]);
    int seen[$];
    presented(dst, int'(port), seen);
    if (seen != expected) begin
      errors++;
      $display("  MISMATCH %s presented on %s: expected cycles %s seen %s", what, port.name(),
               list_text(expected), list_text(seen));
    end
  endfunction

  // Expect a tag on a bus exactly in the listed cycles; poison is checked unless negative
  function automatic void expect_bus(string what, preg_t tag, bus_e bus, int expected[$],
                                     int poison[$]);
    int seen[$];
    foreach (bus_log[i]) begin
      if (bus_log[i].tag == tag && bus_log[i].bus == int'(bus)) begin
        int k = seen.size();
        seen.push_back(bus_log[i].cycle);
        if (k < poison.size() && poison[k] >= 0 && int'(bus_log[i].poison) != poison[k]) begin
          errors++;
          $display("  MISMATCH %s on %s in %0d: expected poison %03b seen %03b", what, bus.name(),
                   bus_log[i].cycle, poison_t'(poison[k]), bus_log[i].poison);
        end
      end
    end
    if (seen != expected) begin
      errors++;
      $display("  MISMATCH %s on %s: expected cycles %s seen %s", what, bus.name(), list_text(
               expected), list_text(seen));
    end
  endfunction

  // Poison on a bus that may carry the bit of a hit applied in the same cycle
  function automatic void expect_bus_poison_either(string what, preg_t tag, bus_e bus, int at,
                                                   poison_t hit);
    foreach (bus_log[i]) begin
      if (bus_log[i].tag == tag && bus_log[i].bus == int'(bus) && bus_log[i].cycle == at
          && bus_log[i].poison != '0 && bus_log[i].poison != hit) begin
        errors++;
        $display("  MISMATCH %s on %s in %0d: expected poison 000 or %03b seen %03b", what,
                 bus.name(), at, hit, bus_log[i].poison);
      end
    end
  endfunction

  function automatic void expect_apply(string what, int at, int thread, seq_t seq,
                                       load_status_e status, poison_t poison);
    if (!apply_log.exists(at)) begin
      errors++;
      $display("  MISMATCH %s: no replay_apply_o in %0d", what, at);
    end else if (apply_log[at].thread != thread_t'(thread) || apply_log[at].seq != seq
                 || apply_log[at].rob_idx != rob_idx_t'(int'(seq) + 64 * thread)
                 || apply_log[at].status != status || apply_log[at].poison != poison) begin
      errors++;
      $display(
          "  MISMATCH %s: replay_apply_o in %0d expected thread %0d seq %0d %s poison %03b seen thread %0d seq %0d %s poison %03b",
          what, at, thread, seq, status.name(), poison, apply_log[at].thread, apply_log[at].seq,
          apply_log[at].status.name(), apply_log[at].poison);
    end
  endfunction

  function automatic void expect_no_apply(string what, int at);
    if (apply_log.exists(at)) begin
      errors++;
      $display("  MISMATCH %s: replay_apply_o valid in %0d for thread %0d seq %0d", what, at,
               apply_log[at].thread, apply_log[at].seq);
    end
  endfunction

  function automatic void expect_free(string what, int at, queue_e queue, int expected);
    int seen = free_log.exists(at) ? free_log[at][queue] : -1;
    expect_equal($sformatf("%s: %s free in %0d", what, queue.name(), at), seen, expected);
  endfunction

  function automatic int entries_of(queue_e queue);
    case (queue)
      QueueIq0: return Iq0Entries;
      QueueIq1: return Iq1Entries;
      QueueMq:  return MqEntries;
      default:  return FqEntries;
    endcase
  endfunction

  function automatic void expect_replayed(string what, int thread, int start, int added);
    expect_equal($sformatf("%s: replayed count of thread %0d", what, thread),
                 int'(replayed_count[thread]), start + added);
  endfunction

  // Empty queues, no statuses or refills due, no throttle
  task automatic settle();
    int waited = 0;
    while (waited < MaxSettle && (lsu_status_q.size() > 0 || lsu_refill_q.size() > 0
           || queue_free[QueueIq0] != QueueCountW'(Iq0Entries)
           || queue_free[QueueIq1] != QueueCountW'(Iq1Entries)
           || queue_free[QueueMq] != QueueCountW'(MqEntries)
           || queue_free[QueueFq] != QueueCountW'(FqEntries))) begin
      @(negedge clk);
      waited++;
      while (lsu_status_q.size() > 0 && lsu_status_q[0].due < cycle)
      void'(lsu_status_q.pop_front());
      while (lsu_refill_q.size() > 0 && lsu_refill_q[0].due < cycle)
      void'(lsu_refill_q.pop_front());
    end
    if (waited >= MaxSettle) begin
      errors++;
      $display("  MISMATCH queues or LSU not idle after %0d cycles", MaxSettle);
    end
    load_plan.delete();
    clear_logs();
  endtask

  // Loads woken in four cycles in a row take the bit of their wakeup cycle
  task automatic poison_bit_case();
    int   at [4];
    seq_t seq[4];
    settle();
    for (int i = 0; i < 4; i++) begin
      send_one(make_op(0, PortLoad, UopLoad, RegInt, preg_t'(8'ha0 + i), RegNone, '0), seq[i],
               at[i]);
    end
    idle(10);
    for (int i = 0; i < 4; i++) begin
      int select = at[i] + 1;
      expect_bus($sformatf("load %0d wakeup", i), preg_t'(8'ha0 + i), BusLoad,
                 '{select + WakeDelayLoad}, '{int'(bit_of(select + WakeDelayLoad))});
      expect_apply($sformatf("load %0d hit", i), select + 5, 0, seq[i], LoadHit, bit_of(
                   select + WakeDelayLoad));
    end
    finish_case("poison bit of the load wakeup");
  endtask

  // A chain keeps the load's bit until the hit clears it, and a reuse of the bit spares it
  task automatic hit_clear_case();
    op_desc_t chain[$];
    seq_t seqs[$];
    seq_t load_seq;
    seq_t other_seq;
    seq_t seq;
    int at;
    int select;
    int other_at;
    int start0 = int'(replayed_count[0]);
    int start1 = int'(replayed_count[1]);
    poison_t load_bit;
    settle();
    send_one(make_op(0, PortLoad, UopLoad, RegInt, 8'hb0, RegNone, '0), load_seq, at);
    select   = at + 1;
    load_bit = bit_of(select + WakeDelayLoad);
    chain.push_back(make_op(0, PortAlu0, UopAlu, RegInt, 8'hb1, RegInt, 8'hb0));
    chain.push_back(make_op(0, PortAlu1, UopAlu, RegInt, 8'hb2, RegInt, 8'hb1));
    chain.push_back(make_op(0, PortAlu0, UopAlu, RegInt, 8'hb3, RegInt, 8'hb2));
    chain.push_back(make_op(0, PortAlu1, UopAlu, RegInt, 8'hb4, RegInt, 8'hb3));
    send_group(chain, seqs, at);

    // A load of thread 1 wakes in S+6 with the same bit and misses
    wait_until(select + 2);
    load_plan[plan_key(1, seq_t'(seq_next[1]))] = LoadMiss;
    send_one(make_op(1, PortLoad, UopLoad, RegInt, 8'hb8, RegNone, '0), other_seq, other_at);
    send_one(make_op(1, PortAlu0, UopAlu, RegInt, 8'hb9, RegInt, 8'hb8), seq, at);
    idle(20);
    expect_bus("load wakeup", 8'hb0, BusLoad, '{select + 3}, '{int'(load_bit)});
    expect_bus("first ALU wakeup", 8'hb1, BusAlu0, '{select + 4}, '{int'(load_bit)});
    expect_bus_poison_either("second ALU wakeup", 8'hb2, BusAlu1, select + 5, load_bit);
    expect_bus("third ALU wakeup", 8'hb3, BusAlu0, '{select + 6}, '{0});
    expect_bus("fourth ALU wakeup", 8'hb4, BusAlu1, '{select + 7}, '{0});
    expect_bus("second load wakeup", 8'hb8, BusLoad, '{select + 6}, '{int'(load_bit)});
    expect_apply("hit", select + 5, 0, load_seq, LoadHit, load_bit);
    expect_apply("miss of the second load", select + 8, 1, other_seq, LoadMiss, load_bit);
    expect_presented("first ALU", 8'hb1, PortAlu0, '{select + 5});
    expect_presented("second ALU", 8'hb2, PortAlu1, '{select + 6});
    expect_presented("third ALU", 8'hb3, PortAlu0, '{select + 7});
    expect_presented("fourth ALU", 8'hb4, PortAlu1, '{select + 8});
    expect_presented("dependent of the second load", 8'hb9, PortAlu0,
                     '{select + 8 + RefillDelay + 3});
    expect_replayed("hit", 0, start0, 0);
    expect_replayed("miss", 1, start1, 1);
    finish_case("poison kept along a chain and cleared on hit");
  endtask

  // Micro-ops dispatched in S+3, S+4 and S+5 of a load read its bit from the bus or table
  task automatic shadow_dispatch_case(load_status_e status);
    seq_t load_seq;
    seq_t seq;
    int at;
    int select;
    int refill;
    int start = int'(replayed_count[0]);
    poison_t load_bit;
    preg_t base = (status == LoadHit) ? 8'hc0 : 8'hc8;
    settle();
    load_plan[plan_key(0, seq_t'(seq_next[0]))] = status;
    send_one(make_op(0, PortLoad, UopLoad, RegInt, base, RegNone, '0), load_seq, at);
    select   = at + 1;
    load_bit = bit_of(select + WakeDelayLoad);
    wait_until(select + 3);
    send_one(make_op(0, PortAlu0, UopAlu, RegInt, base + 1, RegInt, base), seq, at);
    send_one(make_op(0, PortAlu1, UopAlu, RegInt, base + 2, RegInt, base), seq, at);
    send_one(make_op(0, PortAlu0, UopAlu, RegInt, base + 3, RegInt, base), seq, at);
    idle(16);
    refill = select + 5 + RefillDelay;
    if (status == LoadHit) begin
      expect_presented("dispatched in S+3", base + 1, PortAlu0, '{select + 5});
      expect_presented("dispatched in S+4", base + 2, PortAlu1, '{select + 6});
      expect_presented("dispatched in S+5", base + 3, PortAlu0, '{select + 7});
      expect_bus_poison_either("S+4 dispatch wakeup", base + 2, BusAlu1, select + 5, load_bit);
      expect_bus("S+5 dispatch wakeup", base + 3, BusAlu0, '{select + 6}, '{0});
      expect_replayed("hit", 0, start, 0);
    end else begin
      expect_presented("dispatched in S+3", base + 1, PortAlu0, '{refill + 3});
      expect_presented("dispatched in S+4", base + 2, PortAlu1, '{refill + 3});
      expect_presented("dispatched in S+5", base + 3, PortAlu0, '{refill + 4});
      expect_replayed("miss", 0, start, 1);
    end
    finish_case($sformatf("dispatch in the shadow of a %s", status.name()));
  endtask

  // Dependents on every port selected in S+4, and a dependent of one of them
  task automatic dependents_case(load_status_e status);
    op_desc_t group[$];
    seq_t seqs[$];
    seq_t load_seq;
    seq_t store_seq;
    int at;
    int select;
    int again;
    int free_at;
    int start = int'(replayed_count[1]);
    poison_t load_bit;
    preg_t base = (status == LoadHit) ? 8'hd0 : (status == LoadMiss) ? 8'hd8 : 8'he0;
    settle();
    load_plan[plan_key(1, seq_t'(seq_next[1]))] = status;
    send_one(make_op(1, PortLoad, UopLoad, RegInt, base, RegNone, '0), load_seq, at);
    select   = at + 1;
    load_bit = bit_of(select + WakeDelayLoad);
    group.push_back(make_op(1, PortAlu0, UopAlu, RegInt, base + 1, RegInt, base));
    group.push_back(make_op(1, PortMdu, UopMul, RegInt, base + 2, RegInt, base));
    group.push_back(make_op(1, PortLoad, UopLoad, RegInt, base + 3, RegInt, base));
    group.push_back(make_op(1, PortFp, UopFp, RegFp, base + 4, RegInt, base));
    send_group(group, seqs, at);
    group.delete();
    group.push_back(make_op(1, PortAlu1, UopAlu, RegInt, base + 5, RegInt, base + 1));
    group.push_back(make_op(1, PortStore, UopStore, RegNone, '0, RegInt, base));
    send_group(group, seqs, at);
    store_seq = seqs[1];
    idle(24);

    // The cycle in which the dependents are selected again
    again = (status == LoadHit) ? select + 4 : (status == LoadMiss) ? select + 7 + RefillDelay
          : select + 10;
    free_at = select + 6;
    expect_presented("ALU dependent", base + 1, PortAlu0, '{again + 1});
    expect_presented("multiply", base + 2, PortMdu, '{again + 1});
    expect_presented("dependent load", base + 3, PortLoad, '{again + 1});
    expect_presented("FP dependent", base + 4, PortFp, '{again + 1});
    expect_presented("dependent of the ALU", base + 5, PortAlu1, '{again + 2});
    expect_equal("store presented", store_presented(1, store_seq), again + 1);
    expect_bus("multiply wakeup", base + 2, BusMul, '{again + WakeDelayMul}, '{0});
    expect_bus("FP wakeup", base + 4, BusFp, '{again + WakeDelayFp}, '{-1});
    expect_bus("dependent load wakeup", base + 3, BusLoad, '{again + WakeDelayLoad},
               '{int'(bit_of(again + WakeDelayLoad))});
    if (status == LoadHit) begin
      expect_bus_poison_either("FP wakeup", base + 4, BusFp, select + 5, load_bit);
      expect_presented("load", base, PortLoad, '{select + 1});
      expect_apply("hit", select + 5, 1, load_seq, LoadHit, load_bit);
      expect_replayed("hit", 1, start, 0);
    end else if (status == LoadMiss) begin
      expect_presented("load", base, PortLoad, '{select + 1});
      expect_apply("miss", select + 5, 1, load_seq, LoadMiss, load_bit);
      expect_bus("refill wakeup", base, BusRefill, '{select + 6 + RefillDelay}, '{0});
      expect_replayed("miss", 1, start, 5);

      // The load has left MQ, every dropped entry is back in its queue
      expect_free("miss", free_at, QueueMq, MqEntries - 2);
      expect_free("miss", free_at, QueueIq0, Iq0Entries - 1);
      expect_free("miss", free_at, QueueIq1, Iq1Entries - 2);
      expect_free("miss", free_at, QueueFq, FqEntries - 1);
    end else begin
      expect_presented("load", base, PortLoad, '{select + 1, select + 7});
      expect_apply("conflict", select + 5, 1, load_seq, LoadConflict, load_bit);
      expect_bus("load wakeups", base, BusLoad, '{select + 3, select + 9},
                 '{int'(load_bit), int'(bit_of(select + 9))});
      expect_replayed("conflict", 1, start, 6);
      expect_free("conflict", free_at, QueueMq, MqEntries - 3);
    end
    finish_case($sformatf("dependents on every port at a %s", status.name()));
  endtask

  function automatic int store_presented(int thread, seq_t seq);
    int first = -1;
    int count = 0;
    foreach (issue_log[i]) begin
      if (issue_log[i].port == PortStore && issue_log[i].thread == thread
          && issue_log[i].seq == seq) begin
        if (first < 0) first = issue_log[i].cycle;
        count++;
      end
    end
    return (count == 1) ? first : -count - 1;
  endfunction

  // A flush of the load and its dependent at several points of the replay
  task automatic flush_held_case(int offset, load_status_e status);
    int thread = NumThreads - 1;
    seq_t load_seq;
    seq_t seq;
    int at;
    int select;
    int start = int'(replayed_count[thread]);
    preg_t base = preg_t'(8'h10 + 4 * offset + ((status == LoadMiss) ? 0 : 2));
    settle();
    load_plan[plan_key(thread, seq_t'(seq_next[thread]))] = status;
    send_one(make_op(thread, PortLoad, UopLoad, RegInt, base, RegNone, '0), load_seq, at);
    select = at + 1;
    send_one(make_op(thread, PortAlu0, UopAlu, RegInt, base + 1, RegInt, base), seq, at);
    wait_until(select + offset);
    send_flush(thread, load_seq);
    idle(16);
    expect_presented("dependent", base + 1, PortAlu0, no_cycles);
    if (offset <= 5) expect_no_apply("killed load", select + 5);
    if (offset <= WakeDelayLoad)
      expect_bus("killed load wakeup", base, BusLoad, no_cycles, no_cycles);
    else expect_bus("load wakeup", base, BusLoad, '{select + WakeDelayLoad}, '{-1});
    if (offset == 5) expect_replayed("flush in the apply cycle", thread, start, 0);
    else if (offset > 5)
      expect_replayed("flush after the apply", thread, start, (status == LoadConflict) ? 2 : 1);
    else expect_replayed("flush before the status", thread, start, 0);
    if (status == LoadConflict && offset > 5) begin
      expect_presented("conflicted load", base, PortLoad, '{select + 1});
    end
    expect_bus("refill of the killed load", base, BusRefill, no_cycles, no_cycles);
    expect_free("flush", select + offset + 1, QueueMq, MqEntries);
    expect_free("flush", select + offset + 1, QueueIq0, Iq0Entries);
    finish_case($sformatf("flush in S+%0d of a held %s", offset, status.name()));
  endtask

  // A load after a flush takes the killed load's sequence number before that status is due
  task automatic seq_reuse_case();
    int thread = NumThreads - 1;
    op_desc_t group[$];
    seq_t seqs[$];
    seq_t load_seq;
    int at;
    int select;
    int start = int'(replayed_count[thread]);
    settle();
    load_plan[plan_key(thread, seq_t'(seq_next[thread]))] = LoadMiss;
    send_one(make_op(thread, PortLoad, UopLoad, RegInt, 8'h38, RegNone, '0), load_seq, at);
    select = at + 1;
    wait_until(select + 2);
    send_flush(thread, load_seq);

    // The new load and its dependent dispatch in S+3 of the killed load
    group.push_back(make_op(thread, PortLoad, UopLoad, RegInt, 8'h3a, RegNone, '0));
    group.push_back(make_op(thread, PortAlu0, UopAlu, RegInt, 8'h3b, RegInt, 8'h3a));
    send_group(group, seqs, at);
    idle(16);
    expect_equal("new load sequence number", int'(seqs[0]), int'(load_seq));
    expect_presented("killed load", 8'h38, PortLoad, '{select + 1});
    expect_presented("new load", 8'h3a, PortLoad, '{select + 5});
    expect_presented("dependent of the new load", 8'h3b, PortAlu0, '{select + 9});
    expect_no_apply("killed load", select + 5);
    expect_apply("new load", select + 9, thread, load_seq, LoadHit, bit_of(select + 7));
    expect_bus("killed load refill", 8'h38, BusRefill, no_cycles, no_cycles);
    expect_replayed("sequence number reuse", thread, start, 0);
    finish_case("sequence number of a killed load reused before its status");
  endtask

  // Raise the replay level of a thread with conflicts until it is throttled
  task automatic raise_level(int thread);
    seq_t seq;
    int   at;
    load_plan[plan_key(thread, seq_t'(seq_next[thread]))] = LoadConflict;
    send_one(make_op(thread, PortLoad, UopLoad, RegInt, 8'hf0, RegNone, '0), seq, at);
    idle(14);
  endtask

  // Rule 12: a throttled thread's dependents wait for the status, another thread is untouched
  task automatic throttle_case(load_status_e status);
    int thread = 1;
    seq_t load_seq;
    seq_t other_seq;
    seq_t seq;
    int at;
    int select;
    int start;
    preg_t base = (status == LoadHit) ? 8'h40 : (status == LoadMiss) ? 8'h48 : 8'h50;
    settle();
    replay_threshold = '0;
    replay_decay = '1;
    raise_level(thread);
    settle();
    expect_equal("throttle before the case", int'(replay_throttled[thread]), 1);
    start = int'(replayed_count[thread]);
    load_plan[plan_key(thread, seq_t'(seq_next[thread]))] = status;
    send_one(make_op(thread, PortLoad, UopLoad, RegInt, base, RegNone, '0), load_seq, at);
    select = at + 1;
    send_one(make_op(thread, PortAlu0, UopAlu, RegInt, base + 1, RegInt, base), seq, at);
    send_one(make_op(0, PortLoad, UopLoad, RegInt, base + 2, RegNone, '0), other_seq, at);
    send_one(make_op(0, PortAlu1, UopAlu, RegInt, base + 3, RegInt, base + 2), seq, at);
    idle(24);
    if (status == LoadHit) begin
      expect_presented("throttled dependent", base + 1, PortAlu0, '{select + 7});
      expect_replayed("hit", thread, start, 0);
    end else if (status == LoadMiss) begin
      expect_presented("throttled dependent", base + 1, PortAlu0, '{select + 8 + RefillDelay});
      expect_replayed("miss", thread, start, 0);
    end else begin
      expect_presented("conflicted load", base, PortLoad, '{select + 1, select + 7});
      expect_presented("throttled dependent", base + 1, PortAlu0, '{select + 13});
      expect_replayed("conflict", thread, start, 1);
    end
    expect_presented("other thread's dependent", base + 3, PortAlu1, '{select + 7});
    for (int c = select; c < select + 16; c++) begin
      if (throttled_log.exists(c) && throttled_log[c][0]) begin
        errors++;
        $display("  MISMATCH thread 0 throttled in %0d", c);
      end
    end
    replay_threshold = 16'd24;
    replay_decay = 16'd16;
    idle(2);
    expect_equal("throttle after the threshold is raised", int'(replay_throttled[thread]), 0);
    finish_case($sformatf("throttled thread at a %s", status.name()));
  endtask

  // A conflict raises the level and the throttle follows in the next cycle
  task automatic throttle_timing_case();
    int   thread = NumThreads - 1;
    seq_t seq;
    int   at;
    int   select;
    int   start;
    settle();
    replay_threshold = 16'd0;
    replay_decay = '1;
    idle(2);
    start = int'(replayed_count[thread]);
    for (int t = 0; t < NumThreads; t++) begin
      expect_equal($sformatf("replayed count of thread %0d before any replay", t),
                   int'(replayed_count[t]), 0);
    end
    expect_equal("throttle at level zero", int'(replay_throttled[thread]), 0);
    load_plan[plan_key(thread, seq_t'(seq_next[thread]))] = LoadConflict;
    send_one(make_op(thread, PortLoad, UopLoad, RegInt, 8'h30, RegNone, '0), seq, at);
    select = at + 1;
    idle(12);
    expect_replayed("conflict", thread, start, 1);
    expect_equal("throttle before the conflict", throttled_log[select+5][thread], 0);
    expect_equal("throttle after the conflict", throttled_log[select+6][thread], 1);
    for (int t = 0; t < NumThreads; t++) begin
      if (t != thread)
        expect_equal($sformatf("thread %0d throttle", t), throttled_log[select+6][t], 0);
    end

    // With a decay of one every presented micro-op lowers the level
    replay_decay = '0;
    for (int i = 0; i < 4; i++) begin
      send_one(make_op(thread, PortAlu0, UopAlu, RegInt, preg_t'(8'h31 + i), RegNone, '0), seq, at);
    end
    idle(6);
    expect_equal("throttle after the decay", int'(replay_throttled[thread]), 0);
    replay_threshold = 16'd24;
    replay_decay = 16'd16;
    finish_case("throttle set by a conflict and released by the decay");
  endtask

  initial begin
    dispatch = '0;
    rob_alloc = '0;
    flush = '0;
    div_idle = '1;
    cpl = '0;
    load_status = '0;
    replay_threshold = 16'd24;
    replay_decay = 16'd16;
    refill_driven = 1'b0;
    for (int c = 0; c < 2; c++) begin
      for (int tag = 0; tag < 256; tag++) begin
        busy_ready[c][tag]  = 1'b1;
        busy_poison[c][tag] = '0;
      end
    end
    cycle  = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    foreach (seq_next[t]) seq_next[t] = 0;
    clear_watch('0);
    $display("schedule cluster: %0d threads", NumThreads);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Wakeup latencies per port
    latency_case(PortAlu0, UopAlu, RegInt, BusAlu0, WakeDelayAlu);
    latency_case(PortAluBr, UopBranch, RegInt, BusAluBr, WakeDelayAlu);
    latency_case(PortAlu1, UopAlu, RegInt, BusAlu1, WakeDelayAlu);
    latency_case(PortMdu, UopMul, RegInt, BusMul, WakeDelayMul);
    latency_case(PortLoad, UopLoad, RegFp, BusLoad, WakeDelayLoad);
    latency_case(PortFp, UopFp, RegFp, BusFp, WakeDelayFp);

    // Flushed producers never reach a bus
    for (int offset = 0; offset <= WakeDelayLoad; offset++) begin
      killed_wakeup_case(PortLoad, UopLoad, BusLoad, offset);
    end
    for (int offset = 0; offset <= WakeDelayMul; offset++) begin
      killed_wakeup_case(PortMdu, UopMul, BusMul, offset);
    end
    for (int offset = 0; offset <= WakeDelayFp; offset++) begin
      killed_wakeup_case(PortFp, UopFp, BusFp, offset);
    end
    killed_wakeup_case(PortAlu0, UopAlu, BusAlu0, 0);

    back_to_back_case();
    late_chain_case();
    late_case(1'b0);
    late_case(1'b1);

    // Replay: poison bits, statuses, flushes of held entries and the throttle
    throttle_timing_case();
    poison_bit_case();
    hit_clear_case();
    shadow_dispatch_case(LoadHit);
    shadow_dispatch_case(LoadMiss);
    dependents_case(LoadHit);
    dependents_case(LoadMiss);
    dependents_case(LoadConflict);
    flush_held_case(2, LoadMiss);
    flush_held_case(3, LoadMiss);
    flush_held_case(4, LoadMiss);
    flush_held_case(5, LoadMiss);
    flush_held_case(6, LoadMiss);
    flush_held_case(6, LoadConflict);
    seq_reuse_case();
    throttle_case(LoadHit);
    throttle_case(LoadMiss);
    throttle_case(LoadConflict);
    check_covers();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
