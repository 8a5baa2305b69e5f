// APB register unit test

`timescale 1ns / 1ps

module tb_regs;
  import ysmt_pkg::*;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrMode = 12'h008;
  localparam logic [11:0] AddrReplayThreshold = 12'h00C;
  localparam logic [11:0] AddrReplayDecay = 12'h010;
  localparam logic [11:0] AddrVersion = 12'h014;
  localparam logic [11:0] AddrRenameAge = 12'h018;
  localparam logic [11:0] ThreadBase = 12'h100;
  localparam logic [11:0] ThreadCtrl = 12'h00;
  localparam logic [11:0] ThreadState = 12'h04;
  localparam logic [11:0] ThreadStartLo = 12'h08;
  localparam logic [11:0] ThreadStartHi = 12'h0C;
  localparam logic [11:0] ThreadRetired = 12'h10;
  localparam logic [11:0] ThreadIssued = 12'h14;
  localparam logic [11:0] ThreadReplayed = 12'h18;
  localparam logic [31:0] IdValue = 32'h5953_4D54;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam int unsigned ApbWaitLimit = 4;
  localparam int unsigned LongReset = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  retire_t [NumRetireSlots-1:0] retire;
  issue_t [NumIssuePorts-1:0] issue;
  thread_state_e [NumThreads-1:0] thread_state;
  logic [NumThreads-1:0] miss_throttled;
  logic [NumThreads-1:0] replay_throttled;
  logic [NumThreads-1:0][31:0] replayed_count;
  logic mode_static;
  thread_shares_t [NumThreads-1:0] shares;
  thread_ctrl_t [NumThreads-1:0] thread_ctrl;
  logic [NumThreads-1:0][31:0] retired_count;
  logic [NumThreads-1:0][31:0] issued_count;
  logic [15:0] replay_threshold;
  logic [15:0] replay_decay;
  rename_age_t rename_age;

  ysmt_regs dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pwrite_i    (apb_pwrite),
      .apb_paddr_i     (apb_paddr),
      .apb_pwdata_i    (apb_pwdata),
      .apb_prdata_o    (apb_prdata),
      .apb_pready_o    (apb_pready),
      .apb_pslverr_o   (apb_pslverr),
      .retire_i          (retire),
      .issue_i           (issue),
      .thread_state_i    (thread_state),
      .miss_throttled_i  (miss_throttled),
      .replay_throttled_i(replay_throttled),
      .replayed_count_i  (replayed_count),
      .mode_static_o     (mode_static),
      .shares_o          (shares),
      .thread_ctrl_o     (thread_ctrl),
      .retired_count_o   (retired_count),
      .issued_count_o    (issued_count),
      .replay_threshold_o(replay_threshold),
      .replay_decay_o    (replay_decay),
      .rename_age_o      (rename_age)
  );
  always #5 clk = ~clk;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_n = 1'b0;

  // Results
  int passed;
  int failed;
  int errors;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(logic ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  task automatic begin_test(string name);
    errors = 0;
    $display("test %s", name);
  endtask

  task automatic end_test(string name);
    if (errors == 0) begin
      passed++;
      $display("  pass %s", name);
    end else begin
      failed++;
      $display("  FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // Reference counts
  logic [NumThreads-1:0][31:0] model_retired;
  logic [NumThreads-1:0][31:0] model_issued;
  logic traffic;

  function automatic logic [11:0] thread_addr(int unsigned thread, logic [11:0] offset);
    return ThreadBase + 12'(thread * 32) + offset;
  endfunction

  // Drive random retire and issue traffic while enabled, and count it
  always @(negedge clk) begin
    retire = '0;
    issue = '0;
    if (rst_n && traffic) begin
      thread_t thread;
      thread = ThreadW'($urandom_range(NumThreads - 1));
      for (int slot = 0; slot < NumRetireSlots; slot++) begin
        if ($urandom_range(3) != 0) begin
          retire[slot].valid = 1'b1;
          retire[slot].thread = thread;
          retire[slot].trap = $urandom_range(7) == 0;
        end
      end
      for (int port = 0; port < NumIssuePorts; port++) begin
        issue[port].valid = $urandom_range(2) != 0;
        issue[port].uop.thread = ThreadW'($urandom_range(NumThreads - 1));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_retired <= '0;
      model_issued  <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        int retired_now;
        int issued_now;
        retired_now = 0;
        issued_now  = 0;
        for (int slot = 0; slot < NumRetireSlots; slot++) begin
          if (retire[slot].valid && !retire[slot].trap && retire[slot].thread == ThreadW'(thread))
            retired_now++;
        end
        for (int port = 0; port < NumIssuePorts; port++) begin
          if (issue[port].valid && issue[port].uop.thread == ThreadW'(thread)) issued_now++;
        end
        model_retired[thread] <= model_retired[thread] + 32'(retired_now);
        model_issued[thread]  <= model_issued[thread] + 32'(issued_now);
      end
    end
  end

  // Counter outputs follow the model in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      check(retired_count == model_retired, "retired counts");
      check(issued_count == model_issued, "issued counts");
      check(mode_static == dut.mode_static_q, "static mode output");
    end
  end

  // Stay in the access phase until pready is high, sampling just after each falling edge
  // Wait states are counted from reset, and more than ApbWaitLimit of them fail the test.
  int unsigned access_waits;

  task automatic access_phase();
    int unsigned waits;
    waits = 0;
    access_waits = 0;
    #1;
    while (!apb_pready) begin
      if (rst_n) waits++;
      access_waits++;
      if (waits > ApbWaitLimit) begin
        check(1'b0, $sformatf("pready low for %0d cycles of an access phase after reset", waits));
        break;
      end
      @(negedge clk);
      #1;
    end
  endtask

  // One APB transfer, setup then access, sampled in the last cycle of the access phase
  task automatic apb(logic write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                     output logic error);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    access_phase();
    rdata = apb_prdata;
    error = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  // Slave rules of every cycle: pready low while rst_ni is low, pslverr low while pready is low
  always @(negedge clk) begin
    #1;
    if (!rst_n) check(apb_pready === 1'b0, "pready low while rst_ni is low");
    check(!(apb_pslverr !== 1'b0 && apb_pready !== 1'b1), "pslverr low while pready is low");
  end

  task automatic write_expect(logic [11:0] addr, logic [31:0] wdata, logic expect_error);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, wdata, rdata, error);
    check(error == expect_error, $sformatf("write of 0x%03h error %0d", addr, error));
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] value, logic expect_error);
    logic [31:0] rdata;
    logic error;
    apb(1'b0, addr, '0, rdata, error);
    check(error == expect_error, $sformatf("read of 0x%03h error %0d", addr, error));
    if (!expect_error) begin
      check(rdata == value, $sformatf("read of 0x%03h gave 0x%08h, not 0x%08h", addr, rdata, value));
    end
  endtask

  function automatic logic [31:0] config_value();
    return {16'(RobEntries), 8'(NumCheckpoints), 4'd0, 4'(NumThreads)};
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    begin_test("reset_values");
    apply_reset();
    read_expect(AddrId, IdValue, 1'b0);
    read_expect(AddrConfig, config_value(), 1'b0);
    read_expect(AddrMode, 32'd0, 1'b0);
    read_expect(AddrReplayThreshold, 32'd24, 1'b0);
    read_expect(AddrReplayDecay, 32'd16, 1'b0);
    read_expect(AddrVersion, VersionValue, 1'b0);
    read_expect(AddrRenameAge, 32'd16, 1'b0);
    check(rename_age == rename_age_t'(16), "rename age output at its reset value");
    for (int thread = 0; thread < NumThreads; thread++) begin
      read_expect(thread_addr(thread, ThreadStartLo), 32'd0, 1'b0);
      read_expect(thread_addr(thread, ThreadStartHi), 32'd0, 1'b0);
      read_expect(thread_addr(thread, ThreadRetired), 32'd0, 1'b0);
      read_expect(thread_addr(thread, ThreadIssued), 32'd0, 1'b0);
      read_expect(thread_addr(thread, ThreadReplayed), 32'd0, 1'b0);
    end
    end_test("reset_values");
  endtask

  // Read back every writable register, each thread with its own values
  task automatic test_read_back();
    logic [31:0] start_lo[NumThreads];
    logic [31:0] start_hi[NumThreads];
    begin_test("read_back");
    apply_reset();
    write_expect(AddrMode, 32'hFFFF_FFFF, 1'b0);
    write_expect(AddrReplayThreshold, 32'hABCD_1234, 1'b0);
    write_expect(AddrReplayDecay, 32'h5678_9ABC, 1'b0);
    write_expect(AddrRenameAge, 32'hFFFF_FF05, 1'b0);
    for (int thread = 0; thread < NumThreads; thread++) begin
      start_lo[thread] = $urandom();
      start_hi[thread] = $urandom();
      write_expect(thread_addr(thread, ThreadStartLo), start_lo[thread], 1'b0);
      write_expect(thread_addr(thread, ThreadStartHi), start_hi[thread], 1'b0);
    end
    read_expect(AddrMode, 32'd1, 1'b0);
    read_expect(AddrReplayThreshold, 32'h0000_1234, 1'b0);
    read_expect(AddrReplayDecay, 32'h0000_9ABC, 1'b0);
    read_expect(AddrRenameAge, 32'h0000_0005, 1'b0);
    check(rename_age == rename_age_t'(5), "rename age output follows its register");
    check(mode_static && replay_threshold == 16'h1234 && replay_decay == 16'h9ABC,
          "mode and replay outputs follow their registers");
    for (int thread = 0; thread < NumThreads; thread++) begin
      replayed_count[thread] = $urandom();
      read_expect(thread_addr(thread, ThreadReplayed), replayed_count[thread], 1'b0);
    end
    replayed_count = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      read_expect(thread_addr(thread, ThreadStartLo), start_lo[thread], 1'b0);
      read_expect(thread_addr(thread, ThreadStartHi), start_hi[thread], 1'b0);
    end
    write_expect(AddrMode, 32'hFFFF_FFFE, 1'b0);
    read_expect(AddrMode, 32'd0, 1'b0);

    // Accept every rename age limit, the upper bits ignored
    for (int limit = 0; limit < 256; limit++) begin
      write_expect(AddrRenameAge, {24'hA5A5A5, 8'(limit)}, 1'b0);
      read_expect(AddrRenameAge, 32'(limit), 1'b0);
      check(rename_age == rename_age_t'(limit), $sformatf("rename age output of %0d", limit));
    end
    write_expect(AddrRenameAge, 32'h0000_0101, 1'b0);
    read_expect(AddrRenameAge, 32'd1, 1'b0);
    write_expect(AddrRenameAge, 32'h0000_0002, 1'b0);
    read_expect(AddrRenameAge, 32'd2, 1'b0);
    check(rename_age == rename_age_t'(2), "rename age output of 2 after a limit of 1");
    end_test("read_back");
  endtask

  // Read-only registers and unmapped addresses answer with an error and change nothing
  task automatic test_errors();
    logic [11:0] unmapped[$];
    begin_test("errors");
    apply_reset();
    write_expect(AddrId, 32'h1, 1'b1);
    write_expect(AddrConfig, 32'h1, 1'b1);
    write_expect(AddrVersion, 32'h0000_0203, 1'b1);
    read_expect(AddrId, IdValue, 1'b0);
    read_expect(AddrConfig, config_value(), 1'b0);
    read_expect(AddrVersion, VersionValue, 1'b0);
    read_expect(AddrRenameAge, 32'd16, 1'b0);
    for (int thread = 0; thread < NumThreads; thread++) begin
      write_expect(thread_addr(thread, ThreadState), 32'h3, 1'b1);
      write_expect(thread_addr(thread, ThreadRetired), 32'h55, 1'b1);
      write_expect(thread_addr(thread, ThreadIssued), 32'h55, 1'b1);
      write_expect(thread_addr(thread, ThreadReplayed), 32'h55, 1'b1);
      read_expect(thread_addr(thread, ThreadRetired), 32'd0, 1'b0);
      read_expect(thread_addr(thread, ThreadIssued), 32'd0, 1'b0);
    end
    unmapped = '{12'h01C, 12'h0FC, 12'h002, 12'h101, 12'h11C, thread_addr(NumThreads, 12'h0)};
    foreach (unmapped[index]) begin
      write_expect(unmapped[index], 32'hFFFF_FFFF, 1'b1);
      read_expect(unmapped[index], 32'd0, 1'b1);
    end
    read_expect(AddrMode, 32'd0, 1'b0);
    for (int thread = 0; thread < NumThreads; thread++) begin
      read_expect(thread_addr(thread, ThreadStartLo), 32'd0, 1'b0);
      read_expect(thread_addr(thread, ThreadStartHi), 32'd0, 1'b0);
    end
    end_test("errors");
  endtask

  // A control write pulses its bits for one cycle, on the addressed thread only
  task automatic test_control();
    begin_test("control");
    apply_reset();
    for (int thread = 0; thread < NumThreads; thread++) begin
      write_expect(thread_addr(thread, ThreadStartLo), 32'h8000_0000 + 32'(thread), 1'b0);
      write_expect(thread_addr(thread, ThreadStartHi), 32'(thread), 1'b0);
    end
    for (int round = 0; round < 4 * NumThreads; round++) begin
      int unsigned thread;
      logic [3:0] bits;
      thread = round % NumThreads;
      bits = 4'(round / NumThreads + 1) | 4'($urandom_range(15));
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b1;
      apb_paddr = thread_addr(thread, ThreadCtrl);
      apb_pwdata = {28'd0, bits};
      @(negedge clk);
      apb_penable = 1'b1;
      access_phase();
      check(!apb_pslverr, "control write accepted");
      for (int other = 0; other < NumThreads; other++) begin
        check({thread_ctrl[other].park, thread_ctrl[other].wake, thread_ctrl[other].kill,
               thread_ctrl[other].start} == 4'd0, "no control pulse in the access phase");
      end
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      for (int other = 0; other < NumThreads; other++) begin
        logic [3:0] seen;
        seen = {thread_ctrl[other].start, thread_ctrl[other].kill, thread_ctrl[other].wake,
                thread_ctrl[other].park};
        check(seen == (other == thread ? bits : 4'd0), $sformatf(
              "thread %0d control 0x%0h after a write of 0x%0h to thread %0d", other, seen, bits,
              thread));
        check(thread_ctrl[other].start_pc == {32'(other), 32'h8000_0000 + 32'(other)},
              "start pc on the control port");
      end
      @(negedge clk);
      for (int other = 0; other < NumThreads; other++) begin
        check({thread_ctrl[other].park, thread_ctrl[other].wake, thread_ctrl[other].kill,
               thread_ctrl[other].start} == 4'd0, "control pulse lasts one cycle");
      end
    end
    end_test("control");
  endtask

  // State reads follow the state input of each thread
  task automatic test_state();
    begin_test("state");
    apply_reset();
    for (int round = 0; round < 8; round++) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        thread_state[thread] = thread_state_e'((thread + round) % 3);
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        read_expect(thread_addr(thread, ThreadState), 32'((thread + round) % 3), 1'b0);
      end
    end
    end_test("state");
  endtask

  // Counters under random traffic, read over APB while it runs
  task automatic test_counters();
    begin_test("counters");
    apply_reset();
    traffic = 1'b1;
    repeat (200) @(negedge clk);
    for (int round = 0; round < 20; round++) begin
      int unsigned thread;
      logic [31:0] expected;
      thread = $urandom_range(NumThreads - 1);
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = thread_addr(thread, round % 2 == 0 ? ThreadRetired : ThreadIssued);
      @(negedge clk);
      apb_penable = 1'b1;
      access_phase();
      expected = round % 2 == 0 ? model_retired[thread] : model_issued[thread];
      check(!apb_pslverr && apb_prdata == expected, $sformatf(
            "counter read of thread %0d gave %0d, not %0d", thread, apb_prdata, expected));
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      repeat ($urandom_range(20)) @(negedge clk);
    end
    traffic = 1'b0;
    @(negedge clk);
    for (int thread = 0; thread < NumThreads; thread++) begin
      check(model_retired[thread] != 0 && model_issued[thread] != 0, "traffic reached every thread");
    end
    apply_reset();
    @(negedge clk);
    check(retired_count == '0 && issued_count == '0, "counters cleared by reset");
    end_test("counters");
  endtask

  // Write MODE with 1 across a reset of five cycles, the setup phase in reset cycle N
  // Nothing completes while rst_ni is low. The access completes in the second cycle after
  // reset, after one wait state in the first, and MODE then reads 1 when it completed
  // without an error.
  task automatic write_across_reset(string name, int unsigned setup_cycle);
    logic error;
    int unsigned after;
    begin_test(name);
    rst_n = 1'b0;
    @(negedge clk);
    repeat (setup_cycle - 1) @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = AddrMode;
    apb_pwdata = 32'h1;
    for (int reset_cycle = setup_cycle; reset_cycle < LongReset; reset_cycle++) begin
      @(negedge clk);
      apb_penable = 1'b1;
      #1;
      check(!apb_pready && !apb_pslverr, $sformatf(
            "pready %b pslverr %b in reset cycle %0d, an access phase from cycle %0d",
            apb_pready, apb_pslverr, reset_cycle + 1, setup_cycle + 1));
    end
    @(negedge clk);
    rst_n = 1'b1;
    apb_penable = 1'b1;
    access_phase();
    after = access_waits + 1;
    error = apb_pslverr;
    check(after == 2, $sformatf("write completed in cycle %0d after reset, expected 2", after));
    check(!error, "write after reset accepted");
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    check(mode_static == !error, $sformatf("static mode output %b after a write answered with error %b",
                                          mode_static, error));
    read_expect(AddrMode, {31'd0, !error}, 1'b0);
    end_test(name);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    traffic = 1'b0;
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    thread_state = '{default: ThreadRunning};
    miss_throttled = '0;
    replay_throttled = '0;
    replayed_count = '0;
    void'($urandom(7));
    test_reset_values();
    test_read_back();
    test_errors();
    test_control();
    test_state();
    test_counters();
    write_across_reset("write_in_reset", 1);
    write_across_reset("write_at_reset_end", LongReset);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
