// Schedule cluster directed testbench

`timescale 1ns / 1ps

module tb_schedule;
  import ysmt_pkg::*;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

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

  ysmt_schedule dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .dispatch_i     (dispatch),
      .rob_alloc_i    (rob_alloc),
      .flush_i        (flush),
      .div_idle_i     (div_idle),
      .cpl_i          (cpl),
      .load_status_i  (load_status),
      .issue_o        (issue),
      .wakeup_o       (wakeup),
      .queue_free_o   (queue_free),
      .alu_port_load_o(alu_port_load),
      .queue_count_o  (queue_count)
  );

  always #5 clk = ~clk;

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

  initial begin
    dispatch = '0;
    rob_alloc = '0;
    flush = '0;
    div_idle = '1;
    cpl = '0;
    load_status = '0;
    cycle = 0;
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

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
