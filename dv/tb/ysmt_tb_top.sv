// Engine testbench top

`timescale 1ns / 1ps

module ysmt_tb_top;
  import ysmt_pkg::*;

  localparam realtime ClockPeriod = 3.125ns;
  localparam int unsigned IdValue = 32'h5953_4D54;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrThreadBase = 12'h100;
  localparam logic [11:0] OffsetCtrl = 12'h000;
  localparam logic [31:0] CtrlPark = 32'h1;
  localparam logic [31:0] CtrlWake = 32'h2;
  localparam logic [31:0] CtrlKill = 32'h4;
  localparam logic [31:0] CtrlStart = 32'h8;
  localparam logic [11:0] OffsetStartLo = 12'h008;
  localparam logic [11:0] OffsetStartHi = 12'h00C;
  localparam xlen_t RegionBase = 64'h8000_0000;
  localparam xlen_t RegionSize = 64'h10_0000;
  localparam longint ControlDeadline = 600;
  localparam logic [11:0] OffsetRetired = 12'h010;
  localparam logic [11:0] OffsetIssued = 12'h014;
  localparam int unsigned ThreadStride = 32;
  localparam longint LentWaitLimit = 4000;
  localparam longint RegWriteWaitLimit = 5000;
  localparam longint DrainedSwitchDeadline = 5000;
  localparam int unsigned RegWriteRunCap = 8;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrMode = 12'h008;
  localparam logic [11:0] AddrReplayThreshold = 12'h00C;
  localparam logic [11:0] AddrReplayDecay = 12'h010;
  localparam logic [11:0] AddrVersion = 12'h014;
  localparam logic [11:0] AddrRenameAge = 12'h018;
  localparam logic [11:0] AddrShareBase = 12'h200;
  localparam logic [11:0] OffsetState = 12'h004;
  localparam logic [11:0] OffsetReplayed = 12'h018;
  localparam logic [11:0] UnmappedAddresses[7] = '{
      12'h01C, 12'h0FC, 12'h11C, 12'h180, 12'h21C, 12'h280, 12'hFFC
  };
  localparam int unsigned ApbWaitLimit = 4;
  localparam int unsigned ApbResetCycles = 5;

  logic                                           clk = 1'b0;
  logic                                           rst_n = 1'b1;

  // Engine ports
  logic           [    NumThreads-1:0]            fe_valid;
  count_t         [    NumThreads-1:0]            fe_count;
  fe_uop_t        [    NumThreads-1:0][Width-1:0] fe_group;
  count_t         [    NumThreads-1:0]            fe_accept;
  redirect_t      [    NumThreads-1:0]            redirect;
  issue_t         [ NumIssuePorts-1:0]            issue;
  cpl_t           [   NumCplPorts-1:0]            cpl;
  cpl_t           [   NumCplPorts-1:0]            cpl_exec;
  cpl_t           [   NumCplPorts-1:0]            cpl_lsu;
  load_status_t                                   load_status;
  logic           [    NumThreads-1:0]            div_idle;
  logic           [    NumThreads-1:0]            sq_release;
  flush_t         [    NumThreads-1:0]            flush;
  retire_t        [NumRetireSlots-1:0]            retire;
  rf_read_t       [NumRetireSlots-1:0]            rf_read;
  xlen_t          [NumRetireSlots-1:0]            rf_read_data;
  logic           [    NumThreads-1:0]            irq;
  xlen_t          [    NumThreads-1:0]            trap_vector;
  thread_status_t [    NumThreads-1:0]            status;

  logic                                           apb_psel;
  logic                                           apb_penable;
  logic                                           apb_pwrite;
  logic           [              11:0]            apb_paddr;
  logic           [              31:0]            apb_pwdata;
  logic           [              31:0]            apb_prdata;
  logic                                           apb_pready;
  logic                                           apb_pslverr;

  // Links between the neighbor models
  rf_read_t       [               2:0]            lsu_read;
  xlen_t          [               2:0]            lsu_read_data;
  rf_read_t       [               1:0]            lsu_write;
  xlen_t          [               1:0]            lsu_write_data;
  logic           [    NumThreads-1:0]            tohost_valid;
  xlen_t          [    NumThreads-1:0]            tohost_value;
  logic           [    NumThreads-1:0]            finished;
  logic           [    NumThreads-1:0]            active;
  logic           [    NumThreads-1:0]            done;
  logic           [    NumThreads-1:0]            stop;
  int unsigned                                    compare_errors;
  int unsigned                                    tlm_errors;
  int unsigned                                    tlm_status_errors;
  int unsigned                                    measure_errors;
  logic           [    NumThreads-1:0]            drained;
  int unsigned                                    share_errors;
  int unsigned                                    ctrl_errors;

  // Test settings
  string                                          test_name;
  longint                                         max_cycles;
  longint                                         watchdog_limit;
  longint                                         reset_at;
  int unsigned                                    reset_cycles;
  longint                                         drain_limit;
  longint                                         progress_every;
  bit                                             apb_after_reset;
  int unsigned                                    apb_access_waits;

  // APB write across the first reset
  int unsigned                                    apb_reset_write;
  int unsigned                                    apb_reset_ready_seen;
  int unsigned                                    apb_error_idle_seen;

  // Checkpoint isolation in static mode
  int                                             iso_thread;
  logic           [    NumThreads-1:0]            iso_others;
  xlen_t                                          iso_marker_pc;
  longint                                         iso_from;
  longint                                         iso_window;
  int unsigned                                    iso_branches;
  int                                             iso_phase;
  longint                                         iso_armed_at;
  longint                                         iso_start;
  longint                                         iso_retired;
  longint                                         iso_mispredicts;
  longint                                         iso_restores_at;
  longint                                         iso_walks_at;
  bit                                             iso_done;
  bit                                             keep_going;
  int unsigned                                    wake_delay;
  int unsigned                                    parked_cycles   [NumThreads];
  int unsigned                                    wakes;

  // Thread control and interrupt schedule
  int                                             control_thread;
  longint                                         park_at;
  longint                                         wake_at;
  longint                                         kill_at;
  longint                                         start_at;
  int                                             irq_thread;
  longint                                         irq_at;
  logic           [    NumThreads-1:0]            hold_mask;
  longint                                         hold_cycles;
  logic           [    NumThreads-1:0]            irq_q;
  longint                                         kill_check_until;
  longint                                         park_check_until;
  bit                                             start_pending;
  bit                                             irq_taken;
  bit                                             irq_vector_pending;
  bit                                             irq_return_seen;
  xlen_t                                          irq_pc;
  longint                                         irq_retired_after;

  // Share and mode settings
  bit                                             static_mode;
  int                                             rename_age;
  string                                          share_writes;
  string                                          share_writes_late;
  longint                                         share_writes_at;
  string                                          share_reg_test;
  bit                                             share_first_access;
  longint                                         wake_when_lent;

  // Static mode turned on with every thread parked and drained
  longint                                         drained_switch_at;
  longint                                         drained_switch_until;
  bit                                             drained_switch_woken;
  logic           [    NumThreads-1:0]            drained_switch_renamed;
  longint                                         drained_switch_uncovered;
  longint                                         drained_switches;

  // Register writes in mid-traffic
  string                                          reg_writes;
  string                                          reg_write_names [$];
  int unsigned                                    reg_write_values[$];
  longint                                         reg_write_delays[$];
  longint                                         reg_writes_from;
  longint                                         reg_write_gap;
  int unsigned                                    aged_lead;
  int                                             reg_write_next;
  longint                                         reg_write_last;
  longint                                         reg_write_waiting;
  // Replay settings and counts read at the end
  bit                                             replay_write;
  int unsigned                                    replay_threshold;
  int unsigned                                    replay_decay;
  bit                                             replay_counts_read;
  longint                                         replay_issued_total;
  longint                                         replay_replayed_total;
  logic           [              31:0]            replay_threshold_read;
  logic           [              31:0]            replay_decay_read;

  // Run state
  longint                                         cycle;
  longint                                         idle_cycles;
  longint                                         retired_slots;
  int unsigned                                    tb_errors;
  bit                                             finishing;

  // Engine
  ysmt_engine u_engine (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fe_valid_i    (fe_valid),
      .fe_count_i    (fe_count),
      .fe_group_i    (fe_group),
      .fe_accept_o   (fe_accept),
      .redirect_o    (redirect),
      .issue_o       (issue),
      .cpl_i         (cpl),
      .load_status_i (load_status),
      .div_idle_i    (div_idle),
      .sq_release_i  (sq_release),
      .flush_o       (flush),
      .retire_o      (retire),
      .rf_read_o     (rf_read),
      .rf_read_data_i(rf_read_data),
      .irq_i         (irq),
      .trap_vector_i (trap_vector),
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (apb_pwrite),
      .apb_paddr_i   (apb_paddr),
      .apb_pwdata_i  (apb_pwdata),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .status_o      (status)
  );

  // Neighbor models
  ysmt_tb_frontend u_frontend (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .stop_i     (stop),
      .fe_valid_o (fe_valid),
      .fe_count_o (fe_count),
      .fe_group_o (fe_group),
      .fe_accept_i(fe_accept),
      .redirect_i (redirect)
  );

  ysmt_tb_exec u_exec (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .issue_i         (issue),
      .flush_i         (flush),
      .cpl_o           (cpl_exec),
      .div_idle_o      (div_idle),
      .retire_i        (retire),
      .rf_read_i       (rf_read),
      .rf_read_data_o  (rf_read_data),
      .trap_vector_o   (trap_vector),
      .lsu_read_i      (lsu_read),
      .lsu_read_data_o (lsu_read_data),
      .lsu_write_i     (lsu_write),
      .lsu_write_data_i(lsu_write_data)
  );

  ysmt_tb_lsu u_lsu (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .load_issue_i   (issue[PortLoad]),
      .store_issue_i  (issue[PortStore]),
      .flush_i        (flush),
      .retire_i       (retire),
      .cpl_o          (cpl_lsu),
      .load_status_o  (load_status),
      .sq_release_o   (sq_release),
      .rf_read_o      (lsu_read),
      .rf_read_data_i (lsu_read_data),
      .rf_write_o     (lsu_write),
      .rf_write_data_o(lsu_write_data),
      .tohost_valid_o (tohost_valid),
      .tohost_value_o (tohost_value),
      .finished_o     (finished)
  );

  ysmt_tb_compare u_compare (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .retire_i     (retire),
      .active_o     (active),
      .done_o       (done),
      .error_count_o(compare_errors)
  );

  // Reference model
  ysmt_tlm u_tlm (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fe_valid_i    (fe_valid),
      .fe_count_i    (fe_count),
      .fe_group_i    (fe_group),
      .fe_accept_i   (fe_accept),
      .redirect_i    (redirect),
      .issue_i       (issue),
      .cpl_i         (cpl),
      .load_status_i (load_status),
      .div_idle_i    (div_idle),
      .sq_release_i  (sq_release),
      .flush_i       (flush),
      .retire_i      (retire),
      .rf_read_i     (rf_read),
      .rf_read_data_i(rf_read_data),
      .irq_i         (irq),
      .trap_vector_i (trap_vector),
      .status_i      (status),
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (apb_pwrite),
      .apb_paddr_i   (apb_paddr),
      .apb_pwdata_i  (apb_pwdata),
      .apb_pready_i  (apb_pready),
      .apb_pslverr_i (apb_pslverr),
      .error_count_o (tlm_errors),
      .status_error_count_o(tlm_status_errors),
      .drained_o     (drained)
  );

  // Measurement
  ysmt_tb_measure u_measure (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fe_accept_i  (fe_accept),
      .retire_i     (retire),
      .active_i     (active),
      .done_i       (done),
      .error_count_o(measure_errors)
  );

  // Share and fairness checks
  ysmt_tb_share u_share (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fe_valid_i   (fe_valid),
      .fe_count_i   (fe_count),
      .fe_group_i   (fe_group),
      .fe_accept_i  (fe_accept),
      .flush_i      (flush),
      .retire_i     (retire),
      .cpl_i        (cpl),
      .load_status_i(load_status),
      .status_i     (status),
      .active_i     (active),
      .done_i       (done),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (apb_pwdata),
      .apb_prdata_i (apb_prdata),
      .apb_pready_i (apb_pready),
      .apb_pslverr_i(apb_pslverr),
      .error_count_o(share_errors)
  );

  // Thread control order and full-window checks
  ysmt_tb_ctrl u_ctrl (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_i      (cycle),
      .fe_accept_i  (fe_accept),
      .redirect_i   (redirect),
      .issue_i      (issue),
      .cpl_i        (cpl),
      .flush_i      (flush),
      .retire_i     (retire),
      .status_i     (status),
      .error_count_o(ctrl_errors)
  );

  // Cover points
  // Leave them out of a gate-level build, because they probe engine internals that a
  // flattened netlist does not have.
`ifndef YSMT_GATE_LEVEL
  ysmt_tb_cover u_cover (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .redirect_i   (redirect),
      .issue_i      (issue),
      .cpl_i        (cpl),
      .load_status_i(load_status),
      .flush_i      (flush),
      .retire_i     (retire),
      .status_i     (status)
  );
`endif

  assign cpl = cpl_exec | cpl_lsu;
  assign irq = irq_q;

  // Clock
  always #(ClockPeriod / 2) clk = ~clk;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_n = 1'b0;

  // Report a testbench check
  function automatic void tb_fail(string message);
    tb_errors++;
    $display("[%0d] TB ERROR: %s", cycle, message);
  endfunction

  // Read settings
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 4000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    if (!$value$plusargs("drain_cycles=%d", drain_limit)) drain_limit = 3000;
    if (!$value$plusargs("progress_every=%d", progress_every)) progress_every = 20000;
    apb_after_reset = $test$plusargs("apb_after_reset");
    if (!$value$plusargs("apb_reset_write=%d", apb_reset_write)) apb_reset_write = 0;
    apb_reset_ready_seen = 0;
    apb_error_idle_seen = 0;
    if (!$value$plusargs("isolation_thread=%d", iso_thread)) iso_thread = -1;
    if (!$value$plusargs("isolation_others=%h", iso_others)) iso_others = '0;
    if (!$value$plusargs("isolation_marker_pc=%h", iso_marker_pc)) iso_marker_pc = '0;
    if (!$value$plusargs("isolation_from=%d", iso_from)) iso_from = 600;
    if (!$value$plusargs("isolation_window=%d", iso_window)) iso_window = 1500;
    if (!$value$plusargs("isolation_branches=%d", iso_branches)) iso_branches = 8;
    iso_phase = 0;
    iso_done = 0;
    keep_going = $test$plusargs("keep_going");
    if (!$value$plusargs("wake_parked=%d", wake_delay)) wake_delay = 0;
    if (!$value$plusargs("control_thread=%d", control_thread)) control_thread = 1;
    if (!$value$plusargs("park_at=%d", park_at)) park_at = 0;
    if (!$value$plusargs("wake_at=%d", wake_at)) wake_at = 0;
    if (!$value$plusargs("kill_at=%d", kill_at)) kill_at = 0;
    if (!$value$plusargs("start_at=%d", start_at)) start_at = 0;
    if (!$value$plusargs("irq_thread=%d", irq_thread)) irq_thread = 0;
    if (!$value$plusargs("irq_at=%d", irq_at)) irq_at = 0;
    if (!$value$plusargs("hold_mask=%h", hold_mask)) hold_mask = '0;
    if (!$value$plusargs("hold_cycles=%d", hold_cycles)) hold_cycles = 0;
    static_mode = $test$plusargs("static_mode");
    if (!$value$plusargs("rename_age=%d", rename_age)) rename_age = -1;
    if (!$value$plusargs("shares=%s", share_writes)) share_writes = "";
    if (!$value$plusargs("shares_late=%s", share_writes_late)) share_writes_late = "";
    if (!$value$plusargs("shares_at=%d", share_writes_at)) share_writes_at = 0;
    if (!$value$plusargs("share_reg_test=%s", share_reg_test)) share_reg_test = "";
    share_first_access = $test$plusargs("share_first_access");
    if (!$value$plusargs("wake_when_lent=%d", wake_when_lent)) wake_when_lent = 0;
    if (!$value$plusargs("static_drained_at=%d", drained_switch_at)) drained_switch_at = 0;
    if (!$value$plusargs("reg_writes=%s", reg_writes)) reg_writes = "";
    if (!$value$plusargs("reg_writes_from=%d", reg_writes_from)) reg_writes_from = 1000;
    if (!$value$plusargs("reg_write_gap=%d", reg_write_gap)) reg_write_gap = 32;
    if (!$value$plusargs("aged_lead=%d", aged_lead)) aged_lead = 2;
    reg_write_next = 0;
    reg_write_last = 0;
    drained_switch_until = 0;
    drained_switch_woken = 0;
    drained_switch_renamed = '0;
    drained_switch_uncovered = 0;
    drained_switches = 0;
    reg_write_waiting = 0;
    replay_write = 0;
    if ($value$plusargs("replay_threshold=%d", replay_threshold)) replay_write = 1;
    else replay_threshold = 24;
    if ($value$plusargs("replay_decay=%d", replay_decay)) replay_write = 1;
    else replay_decay = 16;
    replay_counts_read = 0;
  end

  // Count cycles and retirements
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      idle_cycles <= 0;
    end else if (retire[0].valid) begin
      idle_cycles <= 0;
      retired_slots <= retired_slots + longint'(retire[0].valid) + longint'(retire[1].valid) +
                       longint'(retire[2].valid) + longint'(retire[3].valid);
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
  end

  // Report progress
  always @(posedge clk) begin
    if (progress_every != 0 && cycle != 0 && cycle % progress_every == 0) begin
      $display("[%0d] %s: %0d retired, %0d TLM errors, %0d compare errors", cycle, test_name,
               retired_slots, tlm_errors, compare_errors);
    end
  end

  // Drive one APB access, the setup phase in the current cycle
  // The access phase lasts until apb_pready is high. Its outputs are sampled in the middle of
  // each cycle, before the rising edge that completes the access.
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    int unsigned waits;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    apb_access_waits = 0;
    forever begin
      #(ClockPeriod / 4);
      rdata = apb_prdata;
      error = apb_pslverr;
      if (apb_pready) break;
      if (rst_n) waits++;
      apb_access_waits++;
      if (waits > ApbWaitLimit) begin
        tb_fail($sformatf("apb_pready low for %0d cycles of the access phase to %h after reset",
                          waits, address));
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // APB slave rules seen by the master
  // apb_pready is low while rst_ni is low, so no access completes in reset, and apb_pslverr is
  // low whenever apb_pready is low. Each rule is reported in the first cycle that breaks it.
  always @(negedge clk) begin
    if (!rst_n && apb_pready !== 1'b0) begin
      if (apb_reset_ready_seen == 0)
        tb_fail($sformatf("apb_pready %b while rst_ni is low", apb_pready));
      apb_reset_ready_seen++;
    end
    if (apb_pslverr !== 1'b0 && apb_pready !== 1'b1) begin
      if (apb_error_idle_seen == 0)
        tb_fail($sformatf("apb_pslverr %b while apb_pready is %b", apb_pslverr, apb_pready));
      apb_error_idle_seen++;
    end
  end

  // Write MODE with 1 across the first reset, the setup phase in reset cycle N of five
  // With N of 1 the access phase starts in reset, and with N of 5 it starts in the first cycle
  // after reset. Either way it must complete in the second cycle after reset, and MODE must
  // then read 1 when the write completed without an error.
  task automatic apb_write_across_reset(int unsigned setup_cycle);
    logic [31:0] rdata;
    logic error;
    longint released;
    longint completed;
    rst_n = 1'b0;
    $display("[%0d] %s: MODE write with its setup phase in reset cycle %0d of %0d", cycle,
             test_name, setup_cycle, ApbResetCycles);
    fork
      begin
        repeat (ApbResetCycles) @(negedge clk);
        rst_n = 1'b1;
        released = cycle;
      end
      begin
        repeat (setup_cycle - 1) @(negedge clk);
        apb_access(1'b1, AddrMode, 32'h1, rdata, error);
        completed = cycle - 1;
      end
    join
    $display("[%0d] %s: MODE write completed in cycle %0d after reset with error %0d, %0d wait states",
             cycle, test_name, completed - released + 1, error, apb_access_waits);
    if (completed - released + 1 != 2)
      tb_fail($sformatf("MODE write across reset completed in cycle %0d after reset, expected 2",
                        completed - released + 1));
    apb_access(1'b0, AddrMode, '0, rdata, error);
    if (error || rdata != 32'h1)
      tb_fail($sformatf("MODE reads %h error %0d after a write that completed without an error",
                        rdata, error));
  endtask

  // Count the retirements and mispredicts of the measured thread in the current window
  // The window starts at the first retirement of the marker pc from iso_armed_at on.
  always @(posedge clk) begin
    if (rst_n && iso_phase != 0 && iso_thread >= 0) begin
      if (iso_start < 0 && cycle >= iso_armed_at) begin
        for (int i = 0; i < NumRetireSlots; i++) begin
          if (iso_start < 0 && retire[i].valid && int'(retire[i].thread) == iso_thread &&
              retire[i].pc == iso_marker_pc) begin
            iso_start = cycle;
            iso_restores_at = u_tlm.recovery_restores[iso_thread];
            iso_walks_at = u_tlm.recovery_walks[iso_thread];
          end
        end
      end
      if (iso_start >= 0 && cycle < iso_start + iso_window) begin
        for (int i = 0; i < NumRetireSlots; i++) begin
          if (retire[i].valid && !retire[i].trap && int'(retire[i].thread) == iso_thread)
            iso_retired++;
        end
        if (flush[iso_thread].valid && !flush[iso_thread].all) iso_mispredicts++;
      end
    end
  end

  // Measure one window and check what the other threads hold
  task automatic isolation_window(int phase, output longint retired, output longint mispredicts,
                                  output longint restores, output longint walks);
    int unsigned expected;
    iso_phase = phase;
    iso_armed_at = cycle + iso_from;
    iso_start = -1;
    iso_retired = 0;
    iso_mispredicts = 0;
    expected = (phase == 1) ? iso_branches : 0;
    while (iso_start < 0 || cycle < iso_start + iso_window + 8) begin
      @(negedge clk);
      if (iso_start < 0 && cycle > iso_armed_at + iso_window) begin
        tb_fail($sformatf("thread %0d did not retire pc %h within %0d cycles", iso_thread,
                          iso_marker_pc, iso_window));
        break;
      end
      if (iso_start >= 0 && (cycle == iso_start + 1 || cycle == iso_start + iso_window)) begin
        for (int t = 0; t < NumThreads; t++) begin
          if (!iso_others[t]) continue;
          if (u_tlm.unresolved_branches(t) != expected)
            tb_fail($sformatf("phase %0d: thread %0d holds %0d unresolved branches in cycle %0d of the window, expected %0d",
                              phase, t, u_tlm.unresolved_branches(t), cycle - iso_start, expected));
        end
      end
    end
    iso_phase = 0;
    retired = iso_retired;
    mispredicts = iso_mispredicts;
    restores = u_tlm.recovery_restores[iso_thread] - iso_restores_at;
    walks = u_tlm.recovery_walks[iso_thread] - iso_walks_at;
    $display("[%0d] %s: phase %0d, thread %0d retired %0d in %0d cycles from cycle %0d, %0d mispredicts, %0d restores, %0d walk-backs",
             cycle, test_name, phase, iso_thread, retired, iso_window, iso_start, mispredicts,
             restores, walks);
  endtask

  // Name the threads of a mask, for example "1 2 3"
  function automatic string thread_names(logic [NumThreads-1:0] mask);
    string names;
    names = "";
    for (int t = 0; t < NumThreads; t++) begin
      if (mask[t]) names = {names, names == "" ? "" : " ", $sformatf("%0d", t)};
    end
    return names;
  endfunction

  // Run the measured thread while the other threads hold their branches, then reset and run it
  // again while they are held back, and compare the two windows
  task automatic isolation_phases();
    logic [31:0] rdata;
    logic error;
    longint retired[2];
    longint mispredicts[2];
    longint restores[2];
    longint walks[2];
    isolation_window(1, retired[0], mispredicts[0], restores[0], walks[0]);

    // Reset with the other threads held, and turn static mode on again
    $display("[%0d] %s: reset, threads %s held", cycle, test_name, thread_names(iso_others));
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    stop = stop | iso_others;
    @(negedge clk);
    apply_reset(reset_cycles);
    if (static_mode) begin
      apb_access(1'b1, AddrMode, 32'h1, rdata, error);
      if (error) tb_fail("MODE write answered with an error");
    end
    isolation_window(2, retired[1], mispredicts[1], restores[1], walks[1]);
    $display("[%0d] %s: releasing threads %s", cycle, test_name, thread_names(iso_others));
    stop = stop & ~iso_others;

    $display("MEASURE checkpoint isolation: thread %0d retired %0d micro-ops in %0d cycles with %0d mispredicts, %0d restores and %0d walk-backs while threads %s held %0d branches each, and %0d with %0d mispredicts, %0d restores and %0d walk-backs while they held none",
             iso_thread, retired[0], iso_window, mispredicts[0], restores[0], walks[0],
             thread_names(iso_others),
             iso_branches, retired[1], mispredicts[1], restores[1], walks[1]);
    if (retired[0] != retired[1])
      tb_fail($sformatf("thread %0d retired %0d micro-ops while the other threads held their checkpoints and %0d while they held none",
                        iso_thread, retired[0], retired[1]));
    if (walks[0] != walks[1])
      tb_fail($sformatf("thread %0d walked back %0d mispredicts while the other threads held their checkpoints and %0d while they held none",
                        iso_thread, walks[0], walks[1]));
    if (mispredicts[0] == 0) tb_fail("no mispredict of the measured thread in the window");
    iso_done = 1;
  endtask

  // Hold reset, release it on a falling edge
  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Read ID in the first cycle after reset
  task automatic check_apb_after_reset();
    logic [31:0] value;
    logic error;
    apb_access(1'b0, AddrId, '0, value, error);
    if (value != IdValue || error)
      tb_fail($sformatf("ID read after reset %h error %0d", value, error));
  endtask

  // Wake a thread that a WFI has parked
  task automatic wake_parked_threads();
    logic [31:0] value;
    logic error;
    for (int t = 0; t < NumThreads; t++) begin
      parked_cycles[t] = (status[t].state == ThreadParked) ? parked_cycles[t] + 1 : 0;
      if (wake_delay == 0 || parked_cycles[t] < wake_delay) continue;
      $display("[%0d] %s: thread %0d parked for %0d cycles, waking it", cycle, test_name, t,
               parked_cycles[t]);
      apb_access(1'b1, AddrThreadBase + 12'(ThreadStride * t) + OffsetCtrl, CtrlWake, value, error);
      if (error) tb_fail($sformatf("THREAD_CTRL(%0d) wake write answered with an error", t));
      parked_cycles[t] = 0;
      wakes++;
    end
  endtask

  // Drain the threads and compare the counters read over APB
  task automatic finish_test();
    longint waited;
    logic [31:0] value;
    logic error;
    finishing = 1;
    stop = '1;
    waited = 0;
    while ((drained & active) != active && waited < drain_limit) begin
      @(negedge clk);
      waited++;
    end
    if ((drained & active) != active) begin
      tb_fail($sformatf(
              "threads %b not drained %0d cycles after the end", active & ~drained, drain_limit));
    end else begin
      $display("[%0d] %s: drained in %0d cycles", cycle, test_name, waited);
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (!active[t]) continue;
      apb_access(1'b0, AddrThreadBase + 12'(ThreadStride * t) + OffsetRetired, '0, value, error);
      if (error || value != status[t].retired) begin
        tb_fail($sformatf(
                "THREAD_RETIRED(%0d) reads %0d error %0d, status shows %0d",
                t,
                value,
                error,
                status[t].retired
                ));
      end
      apb_access(1'b0, AddrThreadBase + 12'(ThreadStride * t) + OffsetIssued, '0, value, error);
      if (error || value != status[t].issued) begin
        tb_fail($sformatf(
                "THREAD_ISSUED(%0d) reads %0d error %0d, status shows %0d",
                t,
                value,
                error,
                status[t].issued
                ));
      end
    end
    replay_read_counters();
  endtask

  // Write the replay throttle registers named on the command line
  task automatic replay_write_throttle();
    logic [31:0] value;
    logic error;
    if (!replay_write) return;
    $display("[%0d] %s: REPLAY_THRESHOLD %0d, REPLAY_DECAY %0d", cycle, test_name,
             replay_threshold, replay_decay);
    apb_access(1'b1, AddrReplayThreshold, replay_threshold, value, error);
    if (error) tb_fail("REPLAY_THRESHOLD write answered with an error");
    apb_access(1'b1, AddrReplayDecay, replay_decay, value, error);
    if (error) tb_fail("REPLAY_DECAY write answered with an error");
    apb_access(1'b0, AddrReplayThreshold, '0, value, error);
    if (error || value != replay_threshold) tb_fail($sformatf("REPLAY_THRESHOLD reads %0d", value));
    apb_access(1'b0, AddrReplayDecay, '0, value, error);
    if (error || value != replay_decay) tb_fail($sformatf("REPLAY_DECAY reads %0d", value));
  endtask

  // Read the replayed counters and the throttle registers after the drain
  task automatic replay_read_counters();
    logic [31:0] value;
    logic error;
    replay_issued_total = 0;
    replay_replayed_total = 0;
    apb_access(1'b0, AddrReplayThreshold, '0, replay_threshold_read, error);
    if (error) tb_fail("REPLAY_THRESHOLD read answered with an error");
    apb_access(1'b0, AddrReplayDecay, '0, replay_decay_read, error);
    if (error) tb_fail("REPLAY_DECAY read answered with an error");
    for (int t = 0; t < NumThreads; t++) begin
      if (!active[t]) continue;
      apb_access(1'b0, AddrThreadBase + 12'(ThreadStride * t) + OffsetReplayed, '0, value, error);
      if (error || value != status[t].replayed) begin
        tb_fail($sformatf(
                "THREAD_REPLAYED(%0d) reads %0d error %0d, status shows %0d",
                t,
                value,
                error,
                status[t].replayed
                ));
      end
      $display("[%0d] %s: thread %0d issued %0d, replayed %0d", cycle, test_name, t,
               status[t].issued, value);
      replay_issued_total += longint'(status[t].issued);
      replay_replayed_total += longint'(value);
    end
    replay_counts_read = 1;
  endtask

  // Replay rate, throttle cover and storm cover named on the command line
  task automatic replay_end_checks();
    int rate_max_pct;
    int two_apart;
    int storm_thread;
    if (!$value$plusargs("replay_max_pct=%d", rate_max_pct) && $test$plusargs("replay_rate_report")) begin
      if (!replay_counts_read || replay_issued_total == 0) begin
        tb_fail("replay rate not measured: the counters were not read after a drain");
      end else begin
        $display("MEASURE replayed issues: %0d of %0d issues over threads %b, %0.2f%% (no target at these settings), REPLAY_THRESHOLD %0d, REPLAY_DECAY %0d",
                 replay_replayed_total, replay_issued_total, active,
                 100.0 * real'(replay_replayed_total) / real'(replay_issued_total),
                 replay_threshold_read, replay_decay_read);
      end
    end
    if ($value$plusargs("replay_max_pct=%d", rate_max_pct)) begin
      real rate;
      if (!replay_counts_read || replay_issued_total == 0) begin
        tb_fail("replay rate not measured: the counters were not read after a drain");
      end else begin
        rate = 100.0 * real'(replay_replayed_total) / real'(replay_issued_total);
        $display("MEASURE replayed issues: %0d of %0d issues over threads %b, %0.2f%% (target below %0d%%), REPLAY_THRESHOLD %0d, REPLAY_DECAY %0d",
                 replay_replayed_total, replay_issued_total, active, rate, rate_max_pct,
                 replay_threshold_read, replay_decay_read);
        if (rate >= real'(rate_max_pct))
          tb_fail($sformatf("replayed issues %0.2f%% of all issues, target below %0d%%", rate,
                            rate_max_pct));
      end
    end
    if ($value$plusargs("expect_two_apart=%d", two_apart)) begin
      longint seen;
      string status_name;
      if (!$value$plusargs("two_apart_status=%s", status_name)) status_name = "any";
      case (status_name)
        "hit":      seen = u_tlm.replay_two_apart[LoadHit];
        "miss":     seen = u_tlm.replay_two_apart[LoadMiss];
        "conflict": seen = u_tlm.replay_two_apart[LoadConflict];
        default:
        seen = u_tlm.replay_two_apart[LoadHit] + u_tlm.replay_two_apart[LoadMiss] +
            u_tlm.replay_two_apart[LoadConflict];
      endcase
      if (seen < two_apart) begin
        tb_fail($sformatf(
                "%0d throttled loads (%s) followed by another thread's load two cycles later, expected %0d",
                seen, status_name, two_apart));
      end
    end
    if ($value$plusargs("storm_thread=%d", storm_thread)) begin
      longint events;
      events = u_tlm.replay_misses[storm_thread] + u_tlm.replay_conflicts[storm_thread];
      $display("MEASURE replay storm: thread %0d had %0d misses and conflicts applied, other threads waited at most %0d cycles in %0d samples (bound %0d)",
               storm_thread, events, u_tlm.storm_max_wait, u_tlm.storm_samples,
               u_tlm.ProgressBound);
      if (events < 100 || u_tlm.storm_samples < 100) begin
        tb_fail($sformatf("replay storm too small: %0d events, %0d progress samples", events,
                          u_tlm.storm_samples));
      end
    end
  endtask

  // Write one thread control register
  task automatic control_write(int thread, logic [11:0] offset, logic [31:0] value, string what);
    logic [31:0] rdata;
    logic error;
    $display("[%0d] %s: %s thread %0d", cycle, test_name, what, thread);
    apb_access(1'b1, AddrThreadBase + 12'(ThreadStride * thread) + offset, value, rdata, error);
    if (error) tb_fail($sformatf("THREAD_CTRL(%0d) %s write answered with an error", thread, what));
  endtask

  // A thread is empty when every status count is zero
  function automatic bit thread_empty(int thread);
    return status[thread].rob_count == 0 && status[thread].iq0_count == 0 &&
        status[thread].iq1_count == 0 && status[thread].mq_count == 0 &&
        status[thread].fq_count == 0 && status[thread].int_regs == 0 &&
        status[thread].fp_regs == 0;
  endfunction

  // Run the park, wake, kill, start and interrupt schedule
  task automatic control_threads();
    int t;
    t = control_thread;

    // Release the held threads
    if (hold_cycles != 0 && cycle >= hold_cycles && stop != '0) begin
      $display("[%0d] %s: releasing threads %b", cycle, test_name, stop);
      stop = '0;
    end

    // Park, then check that the thread lets its micro-ops retire
    if (park_at != 0 && cycle == park_at) begin
      control_write(t, OffsetCtrl, CtrlPark, "parking");
      park_check_until = cycle + ControlDeadline;
    end
    if (park_check_until != 0) begin
      if (status[t].state == ThreadParked && status[t].rob_count == 0) begin
        $display("[%0d] %s: thread %0d parked and empty", cycle, test_name, t);
        park_check_until = 0;
      end else if (cycle > park_check_until || (wake_at != 0 && cycle >= wake_at)) begin
        tb_fail($sformatf("thread %0d not parked and empty: state %0d rob %0d", t,
                          status[t].state, status[t].rob_count));
        park_check_until = 0;
      end
    end
    if (wake_at != 0 && cycle == wake_at) control_write(t, OffsetCtrl, CtrlWake, "waking");

    // Kill, then check that every count of the thread drains to zero
    if (kill_at != 0 && cycle == kill_at) begin
      u_compare.stop_checking(t);
      control_write(t, OffsetCtrl, CtrlKill, "killing");
      kill_check_until = cycle + ControlDeadline;
    end
    if (kill_check_until != 0) begin
      if (status[t].state == ThreadStopped && thread_empty(t)) begin
        $display("[%0d] %s: thread %0d stopped and every status count is zero", cycle, test_name,
                 t);
        kill_check_until = 0;
      end else if (cycle > kill_check_until || (start_at != 0 && cycle >= start_at)) begin
        tb_fail($sformatf(
                "thread %0d after a kill: state %0d rob %0d queues %0d %0d %0d %0d regs %0d %0d", t,
                status[t].state, status[t].rob_count, status[t].iq0_count, status[t].iq1_count,
                status[t].mq_count, status[t].fq_count, status[t].int_regs, status[t].fp_regs));
        kill_check_until = 0;
      end
    end
    if (start_at != 0 && cycle == start_at) begin
      xlen_t start_pc;
      start_pc = RegionBase + RegionSize * xlen_t'(t);
      control_write(t, OffsetStartLo, start_pc[31:0], "setting the start pc of");
      control_write(t, OffsetStartHi, start_pc[63:32], "setting the start pc of");
      control_write(t, OffsetCtrl, CtrlStart, "starting");
      start_pending = 1;
    end

    // Raise the interrupt, the retire monitor lowers it
    if (irq_at != 0 && cycle == irq_at) begin
      $display("[%0d] %s: interrupt request to thread %0d", cycle, test_name, irq_thread);
      irq_q[irq_thread] = 1'b1;
    end
  endtask

  // Check the restart and interrupt slots of the controlled threads
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumRetireSlots; i++) begin
        retire_t slot;
        slot = retire[i];
        if (!slot.valid) continue;

        // A started thread retires from its start pc first
        if (start_pending && int'(slot.thread) == control_thread) begin
          if (slot.pc != RegionBase + RegionSize * xlen_t'(control_thread)) begin
            tb_fail($sformatf("thread %0d retires pc %h first after its start", control_thread,
                              slot.pc));
          end else begin
            $display("[%0d] %s: thread %0d runs again from its start pc", cycle, test_name,
                     control_thread);
          end
          start_pending = 0;
        end

        if (int'(slot.thread) != irq_thread || irq_at == 0) continue;
        if (irq_taken) irq_retired_after++;
        if (irq_taken && !slot.trap && slot.pc == irq_pc) irq_return_seen = 1;
        if (irq_vector_pending) begin
          irq_vector_pending = 0;
          if (slot.pc != trap_vector[irq_thread])
            tb_fail($sformatf("thread %0d retires pc %h after its interrupt, trap vector %h",
                              irq_thread, slot.pc, trap_vector[irq_thread]));
        end
        if (slot.intr) begin
          if (!irq_q[irq_thread] || irq_taken) tb_fail("interrupt slot without a request");

          // Lower the request after the reference model has sampled it in this cycle
          if (!slot.trap || slot.cause != 6'd11 || slot.npc != trap_vector[irq_thread] ||
              slot.rd_class != RegNone || slot.store) begin
            tb_fail($sformatf("interrupt slot trap %0d cause %0d npc %h rd class %0d store %0d",
                              slot.trap, slot.cause, slot.npc, slot.rd_class, slot.store));
          end
          $display("[%0d] %s: thread %0d interrupt taken at pc %h, vector %h", cycle, test_name,
                   irq_thread, slot.pc, slot.npc);
          irq_q[irq_thread] <= 1'b0;
          irq_taken = 1;
          irq_vector_pending = 1;
          irq_pc = slot.pc;
        end
      end
    end
  end

  // Report what the schedule left undone
  function automatic void check_control_end();
    if (irq_at != 0 && !irq_taken) tb_fail($sformatf("thread %0d interrupt never taken", irq_thread));
    if (irq_taken && !irq_return_seen)
      tb_fail($sformatf("thread %0d never returned to the interrupted pc %h", irq_thread, irq_pc));
    if (start_pending) tb_fail($sformatf("thread %0d retired nothing after its start", control_thread));
    if (kill_check_until != 0) tb_fail("kill check still pending at the end");
    if (park_check_until != 0) tb_fail("park check still pending at the end");
    if (iso_thread >= 0 && !iso_done) tb_fail("checkpoint isolation not measured in both phases");
    if (drained_switch_at != 0 && drained_switches == 0)
      tb_fail("no thread group after a switch to static mode with every thread drained");
    if (reg_write_next < reg_write_names.size())
      tb_fail($sformatf("%0d of %0d register writes not made before the programs ended",
                        reg_write_names.size() - reg_write_next, reg_write_names.size()));
  endfunction

  // Several THREAD_CTRL bits in one write, and the flush of a full reorder buffer
  localparam longint CtrlSettleCycles = 16;
  localparam int unsigned CtrlWakeAfterDefault = 300;

  typedef enum int unsigned {
    CtrlWaiting,
    CtrlWritten,
    CtrlParked,
    CtrlDone
  } ctrl_step_e;

  longint                                         ctrl_at;
  logic           [              31:0]            ctrl_value;
  string                                          ctrl_end;
  int unsigned                                    ctrl_wake_after;
  ctrl_step_e                                     ctrl_step;
  thread_state_e                                  ctrl_expected;
  longint                                         ctrl_deadline;
  longint                                         ctrl_wake_at;
  bit                                             ctrl_restarted;
  logic           [    NumThreads-1:0]            park_mask;
  bit                                             park_mask_done;
  string                                          full_window;
  int                                             full_window_thread;
  int unsigned                                    full_window_entries;
  bit                                             full_window_armed;

  initial begin
    if (!$value$plusargs("ctrl_at=%d", ctrl_at)) ctrl_at = 0;
    if (!$value$plusargs("ctrl_value=%h", ctrl_value)) ctrl_value = '0;
    if (!$value$plusargs("ctrl_end=%s", ctrl_end)) ctrl_end = "";
    if (!$value$plusargs("ctrl_wake_after=%d", ctrl_wake_after))
      ctrl_wake_after = CtrlWakeAfterDefault;
    if (!$value$plusargs("park_mask=%h", park_mask)) park_mask = '0;
    if (!$value$plusargs("full_window=%s", full_window)) full_window = "";
    if (!$value$plusargs("full_window_thread=%d", full_window_thread)) full_window_thread = 0;
    if (!$value$plusargs("full_window_entries=%d", full_window_entries))
      full_window_entries = RobEntries;
    ctrl_step = CtrlWaiting;
    ctrl_restarted = 0;
    park_mask_done = 0;
    full_window_armed = 0;
  end

  function automatic bit ctrl_pending();
    return (ctrl_at != 0 && ctrl_step != CtrlDone) || (full_window_armed && !u_ctrl.window_done);
  endfunction

  function automatic string state_name(logic [1:0] state);
    case (state)
      ThreadRunning: return "running";
      ThreadParked:  return "parked";
      ThreadStopped: return "stopped";
      default:       return $sformatf("state %0d", state);
    endcase
  endfunction

  // Apply the bits in the order kill, start, park, wake to the state before the write
  function automatic thread_state_e ctrl_outcome(thread_state_e previous, logic [3:0] value);
    thread_state_e state;
    state = previous;
    if (value[2]) state = ThreadStopped;
    if (value[3] && state == ThreadStopped) state = ThreadRunning;
    if (value[0] && state == ThreadRunning) state = ThreadParked;
    if (value[1] && state == ThreadParked) state = ThreadRunning;
    return state;
  endfunction

  task automatic read_thread_state(int thread, output logic [1:0] state);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b0, AddrThreadBase + 12'(ThreadStride * thread) + OffsetState, '0, rdata, error);
    if (error) tb_fail($sformatf("THREAD_STATE(%0d) read answered with an error", thread));
    state = rdata[1:0];
  endtask

  // Write +ctrl_value to THREAD_CTRL of the control thread, then read the state it ends in
  task automatic ctrl_order_schedule();
    int t;
    logic [1:0] state;
    xlen_t start_pc;
    t = control_thread;
    start_pc = RegionBase + RegionSize * xlen_t'(t);
    if (ctrl_at == 0 || ctrl_step == CtrlDone) return;

    // Start the comparison again once the thread is resumed
    if (ctrl_step != CtrlWaiting && !ctrl_restarted && u_ctrl.order_resume_cycle >= 0 &&
        ctrl_expected != ThreadStopped) begin
      u_compare.restart_checking(t);
      ctrl_restarted = 1;
    end

    case (ctrl_step)
      CtrlWaiting: begin
        if (cycle < ctrl_at) return;
        read_thread_state(t, state);
        $display("[%0d] %s: THREAD_STATE(%0d) reads %s before the write", cycle, test_name, t,
                 state_name(state));
        if (state == ThreadStopped && !thread_empty(t))
          tb_fail($sformatf("thread %0d is stopped but still holds micro-ops", t));
        ctrl_expected = ctrl_outcome(thread_state_e'(state), ctrl_value[3:0]);
        if (ctrl_end != state_name(ctrl_expected))
          tb_fail($sformatf("+ctrl_end=%s, but writing %h to a %s thread leaves it %s", ctrl_end,
                            ctrl_value, state_name(state), state_name(ctrl_expected)));
        control_write(t, OffsetStartLo, start_pc[31:0], "setting the start pc of");
        control_write(t, OffsetStartHi, start_pc[63:32], "setting the start pc of");
        if (ctrl_value[2] && state != ThreadStopped) u_compare.stop_checking(t);
        control_write(t, OffsetCtrl, ctrl_value, $sformatf("writing %h to THREAD_CTRL of",
                                                           ctrl_value));
        u_ctrl.arm_order(t, ctrl_value[3:0], cycle - 1, start_pc, thread_state_e'(state),
                         ctrl_expected == ThreadParked);
        ctrl_deadline = cycle + ControlDeadline;
        ctrl_step = CtrlWritten;
      end

      // Read the state once the resume has settled, or at the deadline
      CtrlWritten: begin
        if (!(ctrl_value[3] && u_ctrl.order_resume_cycle >= 0 &&
              cycle >= u_ctrl.order_resume_cycle + CtrlSettleCycles) &&
            !(!ctrl_value[3] && u_ctrl.order_stop_cycle >= 0 &&
              cycle >= u_ctrl.order_stop_cycle + CtrlSettleCycles) &&
            cycle < ctrl_deadline)
          return;
        if (ctrl_value[3] && u_ctrl.order_resume_cycle < 0)
          tb_fail($sformatf("no RedirectResume of thread %0d within %0d cycles of the write", t,
                            ControlDeadline));
        read_thread_state(t, state);
        $display("[%0d] %s: THREAD_STATE(%0d) reads %s after the write, expected %s", cycle,
                 test_name, t, state_name(state), state_name(ctrl_expected));
        if (state != ctrl_expected)
          tb_fail($sformatf("THREAD_STATE(%0d) reads %s after writing %h, expected %s", t,
                            state_name(state), ctrl_value, state_name(ctrl_expected)));
        if (status[t].state != ctrl_expected)
          tb_fail($sformatf("status_o[%0d].state is %s after writing %h, expected %s", t,
                            state_name(status[t].state), ctrl_value, state_name(ctrl_expected)));
        if (ctrl_expected == ThreadParked) begin
          ctrl_wake_at = cycle + ctrl_wake_after;
          ctrl_step = CtrlParked;
        end else begin
          ctrl_step = CtrlDone;
        end
      end

      // Wake a thread that the write parked
      CtrlParked: begin
        if (cycle < ctrl_wake_at) return;
        u_ctrl.release_park_hold();
        control_write(t, OffsetCtrl, CtrlWake, "waking");
        ctrl_step = CtrlDone;
      end
      default: ;
    endcase
  endtask

  // Park the threads of +park_mask, then kill or interrupt a thread that holds +full_window_entries
  task automatic full_window_schedule();
    int t;
    t = full_window_thread;
    if (park_mask != '0 && !park_mask_done) begin
      for (int p = 0; p < NumThreads; p++) begin
        if (park_mask[p]) control_write(p, OffsetCtrl, CtrlPark, "parking");
      end
      park_mask_done = 1;
    end
    if (full_window == "" || full_window_armed) return;
    if (32'(status[t].rob_count) != full_window_entries) return;
    if (full_window == "irq") begin
      if (irq_thread != t) tb_fail("+irq_thread must name the thread of +full_window");
      $display("[%0d] %s: interrupt request to thread %0d with %0d entries held", cycle,
               test_name, t, full_window_entries);
      irq_q[t] = 1'b1;
      irq_at = cycle;
      u_ctrl.arm_full_window(t, RedirectTrap, full_window_entries);
    end else if (full_window == "kill") begin
      if (control_thread != t) tb_fail("+control_thread must name the thread of +full_window");
      u_compare.stop_checking(t);
      control_write(t, OffsetCtrl, CtrlKill, $sformatf("killing with %0d entries held",
                                                       full_window_entries));
      kill_check_until = cycle + ControlDeadline;
      u_ctrl.arm_full_window(t, RedirectStop, full_window_entries);
    end else begin
      tb_fail($sformatf("+full_window=%s is neither irq nor kill", full_window));
    end
    full_window_armed = 1;
  endtask

  // Report what the control write and the full window left undone
  function automatic void ctrl_end_checks();
    if (ctrl_at != 0 || full_window != "")
      $display("%s: %0d thread control check errors", test_name, ctrl_errors);
    if (ctrl_at != 0 && ctrl_step != CtrlDone)
      tb_fail($sformatf("the write of %h to THREAD_CTRL(%0d) was not followed to its end", ctrl_value,
                        control_thread));
    if (ctrl_at != 0 && ctrl_value[3] && ctrl_expected != ThreadStopped && !u_ctrl.order_retired_start)
      tb_fail($sformatf("thread %0d never retired its start pc after the write", control_thread));
    if (full_window != "" && !full_window_armed)
      tb_fail($sformatf("thread %0d never held %0d reorder buffer entries", full_window_thread,
                        full_window_entries));
    if (full_window_armed && !u_ctrl.window_done)
      tb_fail($sformatf("the full-window flush of thread %0d was not followed to its end",
                        full_window_thread));
  endfunction

  // Share registers: SHARE(T,R) at 0x200 + 32T + 4R, minimum in [8:0], cap in [24:16]
  function automatic logic [11:0] share_address(int thread, int resource);
    return AddrShareBase + 12'(ThreadStride * thread) + 12'(4 * resource);
  endfunction

  function automatic logic [31:0] share_value(int minimum, int cap);
    return (32'(cap) << 16) | 32'(minimum);
  endfunction

  // Write the share list T.R.MIN.CAP,... and the mode
  task automatic write_shares(string list);
    logic [31:0] rdata;
    logic error;
    int start;
    int thread;
    int resource;
    int minimum;
    int cap;
    string item;
    list = {list, ","};
    start = 0;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] != ",") continue;
      item = list.substr(start, i - 1);
      start = i + 1;
      if (item.len() == 0) continue;
      if ($sscanf(item, "%d.%d.%d.%d", thread, resource, minimum, cap) != 4) begin
        tb_fail($sformatf("share setting %s is not T.R.MIN.CAP", item));
        continue;
      end
      apb_access(1'b1, share_address(thread, resource), share_value(minimum, cap), rdata, error);
      if (error) tb_fail($sformatf("SHARE(%0d,%0d) write %s answered with an error", thread, resource, item));
    end
  endtask

  task automatic share_setup();
    logic [31:0] rdata;
    logic error;
    if (share_reg_test != "") share_register_test();
    if (static_mode) begin
      $display("[%0d] %s: static mode", cycle, test_name);
      apb_access(1'b1, AddrMode, 32'h1, rdata, error);
    end
    if (rename_age >= 0) begin
      $display("[%0d] %s: age limit %0d", cycle, test_name, rename_age);
      apb_access(1'b1, AddrRenameAge, 32'(rename_age), rdata, error);
      if (error != u_share.rename_age_refused(8'(rename_age)))
        tb_fail($sformatf("RENAME_AGE write of %0d answered with error %0d", rename_age, error));
    end
    if (share_writes != "") write_shares(share_writes);
    if (reg_writes != "") parse_reg_writes(reg_writes);
  endtask

  task automatic share_schedule();
    if (share_writes_at != 0 && cycle >= share_writes_at) begin
      $display("[%0d] %s: writing shares %s", cycle, test_name, share_writes_late);
      write_shares(share_writes_late);
      share_writes_at = 0;
    end

    // Wake the parked thread once others hold part of its minimum, or give up after a while
    if (wake_when_lent != 0 && cycle >= wake_when_lent &&
        status[control_thread].state == ThreadParked) begin
      if (u_share.lent_resource(control_thread) >= 0 || cycle >= wake_when_lent + LentWaitLimit) begin
        control_write(control_thread, OffsetCtrl, CtrlWake, "waking");
        wake_when_lent = 0;
      end
    end
  endtask

  // Park every thread, turn static mode on once all are drained, then wake them
  task automatic drained_switch_schedule();
    logic [31:0] rdata;
    logic error;
    bit drained;
    if (drained_switch_at == 0 || cycle < drained_switch_at) return;

    // Park every thread once
    if (drained_switch_until == 0) begin
      for (int t = 0; t < NumThreads; t++) control_write(t, OffsetCtrl, CtrlPark, "parking");
      drained_switch_until = cycle + DrainedSwitchDeadline;
      return;
    end

    // Switch and wake once every thread is parked and empty
    if (!drained_switch_woken) begin
      drained = 1;
      for (int t = 0; t < NumThreads; t++) begin
        drained &= status[t].state == ThreadParked && thread_empty(t);
      end
      if (drained) begin
        $display("[%0d] %s: every thread parked and drained, turning static mode on", cycle,
                 test_name);
        drained_switch_woken   = 1;
        drained_switch_renamed = '0;
        apb_access(1'b1, AddrMode, 32'h1, rdata, error);
        if (error) tb_fail("MODE write answered with an error");
        for (int t = 0; t < NumThreads; t++) control_write(t, OffsetCtrl, CtrlWake, "waking");
      end else if (cycle > drained_switch_until) begin
        tb_fail($sformatf("threads not parked and drained %0d cycles after the parks",
                          DrainedSwitchDeadline));
        drained_switch_at = 0;
      end
    end
  endtask

  // Check the covered pools from the drained switch on
  // Every pool must cover its minimums in every cycle from the MODE write on, so that the
  // partition checker checks the minimum of every running thread from the first choice. A
  // partition netlist has no checker, so a test with a drained switch fails at gate level.
`ifndef YSMT_GATE_PARTITION
  always @(negedge clk) begin
    logic [NumResources-1:0] covered;
    if (rst_n && drained_switch_woken) begin
      covered = u_engine.u_rename_dispatch.u_partition.u_props_partition.covered;
      if (covered != '1) begin
        if (drained_switch_uncovered == 0)
          tb_fail($sformatf("pools %b do not cover the unmet minimums after the drained switch",
                            covered));
        drained_switch_uncovered++;
      end
      for (int t = 0; t < NumThreads; t++) begin
        if (fe_accept[t] != 0) drained_switch_renamed[t] = 1'b1;
      end
      if (drained_switch_renamed == '1 && drained_switches == 0 &&
          drained_switch_uncovered == 0) begin
        drained_switches++;
        $display("[%0d] %s: every thread renamed after the drained switch, minimums checked in every cycle",
                 cycle, test_name);
      end
    end
  end
`endif

  // Read the list NAME:VALUE,... of +reg_writes
  // NAME is age (RENAME_AGE) or mode (MODE). An item waits for a thread passed over under its ROB
  // minimum, or with +N it is written N cycles after the write before it.
  function automatic void parse_reg_writes(string list);
    int start;
    string item;
    string name;
    string value_text;
    string delay_text;
    int colon;
    int plus;
    list = {list, ","};
    start = 0;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] != ",") continue;
      item  = list.substr(start, i - 1);
      start = i + 1;
      if (item.len() == 0) continue;

      // Split NAME:VALUE+DELAY
      colon = -1;
      plus  = item.len();
      for (int c = 0; c < item.len(); c++) begin
        if (item[c] == 8'h3a && colon < 0) colon = c;
        if (item[c] == 8'h2b) plus = c;
      end
      name = (colon > 0) ? item.substr(0, colon - 1) : "";
      value_text = (colon >= 0 && plus > colon + 1) ? item.substr(colon + 1, plus - 1) : "";
      delay_text = (plus + 1 < item.len()) ? item.substr(plus + 1, item.len() - 1) : "";
      if (!(name == "age" || name == "mode") || value_text.len() == 0 ||
          (plus < item.len() && delay_text.len() == 0)) begin
        tb_fail($sformatf("register write %s is not age:VALUE or mode:VALUE, with +CYCLES or without",
                          item));
        continue;
      end
      reg_write_names.push_back(name);
      reg_write_values.push_back(value_text.atoi());
      reg_write_delays.push_back((plus < item.len()) ? delay_text.atoi() : -1);
    end
  endfunction

  // Make the next register write once its condition holds
  // An aged write waits for a run of passes that reaches the age limit less +aged_lead, so that
  // its access phase two cycles later falls while the thread is aged. Under a large or zero limit
  // a run of a few passes is enough.
  task automatic reg_write_schedule();
    logic [31:0] rdata;
    logic error;
    int unsigned limit;
    int unsigned wanted;
    int unsigned run;
    if (reg_write_next >= reg_write_names.size() || cycle < reg_writes_from) return;
    if (reg_write_delays[reg_write_next] >= 0) begin
      if (cycle < reg_write_last + reg_write_delays[reg_write_next]) return;
      run = u_share.longest_run_now();
    end else begin
      if (cycle < reg_write_last + reg_write_gap) return;
      if (reg_write_waiting == 0) reg_write_waiting = cycle;
      limit = u_share.rename_age;
      if (limit == 0 || limit > RegWriteRunCap) limit = RegWriteRunCap;
      wanted = (limit > aged_lead) ? limit - aged_lead : 1;
      run = u_share.longest_run_now();
      if (run < wanted) begin
        if (cycle > reg_write_waiting + RegWriteWaitLimit) begin
          tb_fail($sformatf("no run of %0d passes for the write %s:%0d within %0d cycles", wanted,
                            reg_write_names[reg_write_next], reg_write_values[reg_write_next],
                            RegWriteWaitLimit));
          reg_write_next = reg_write_names.size();
        end
        return;
      end
    end
    if (reg_write_names[reg_write_next] == "age") begin
      apb_access(1'b1, AddrRenameAge, 32'(reg_write_values[reg_write_next]), rdata, error);
      $display("[%0d] %s: RENAME_AGE %0d written with a run of %0d passes in progress, %s", cycle,
               test_name, reg_write_values[reg_write_next], run, error ? "refused" : "accepted");
    end else begin
      apb_access(1'b1, AddrMode, 32'(reg_write_values[reg_write_next]), rdata, error);
      $display("[%0d] %s: MODE %0d written with a run of %0d passes in progress", cycle, test_name,
               reg_write_values[reg_write_next], run);
      if (error) tb_fail("MODE write answered with an error");
    end
    reg_write_next++;
    reg_write_last = cycle;
    reg_write_waiting = 0;
  endtask

  // Read a SHARE register in the first cycle after reset, the share model checks the value
  task automatic share_access_after_reset();
    logic [31:0] rdata;
    logic error;
    apb_access(1'b0, share_address(NumThreads - 1, ResIntReg), '0, rdata, error);
    apb_access(1'b0, AddrMode, '0, rdata, error);
    $display("[%0d] %s: SHARE(%0d,%0d) reads %h right after reset", cycle, test_name,
             NumThreads - 1, ResIntReg, rdata);
  endtask

  // Expect one read value and error answer
  task automatic expect_read(logic [11:0] address, logic [31:0] expected, logic check_value,
                             logic expected_error);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b0, address, '0, rdata, error);
    if (error != expected_error)
      tb_fail($sformatf("read of %h answered with error %0d, expected %0d", address, error,
                        expected_error));
    if (check_value && rdata != expected)
      tb_fail($sformatf("read of %h gives %h, expected %h", address, rdata, expected));
  endtask

  task automatic expect_write(logic [11:0] address, logic [31:0] value, logic expected_error);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b1, address, value, rdata, error);
    if (error != expected_error)
      tb_fail($sformatf("write of %h to %h answered with error %0d, expected %0d", value, address,
                        error, expected_error));
  endtask

  // Register tests: reset values, refused writes, unmapped addresses
  task automatic share_register_test();
    logic [31:0] config_value;
    int pool;
    int minimum;
    config_value = {16'(RobEntries), 8'(NumCheckpoints), 4'b0, 4'(NumThreads)};

    if (share_reg_test == "reset" || share_reg_test == "all") begin
      $display("[%0d] %s: reading every register after reset", cycle, test_name);
      expect_read(AddrId, IdValue, 1, 0);
      expect_read(AddrConfig, config_value, 1, 0);
      expect_read(AddrMode, '0, 0, 0);
      expect_read(AddrReplayThreshold, '0, 0, 0);
      expect_read(AddrReplayDecay, '0, 0, 0);
      expect_read(AddrVersion, 32'h0000_0100, 1, 0);
      expect_read(AddrRenameAge, 32'd16, 1, 0);
      for (int t = 0; t < NumThreads; t++) begin
        logic [11:0] base;
        base = AddrThreadBase + 12'(ThreadStride * t);
        expect_read(base + OffsetState, 32'(ThreadRunning), 1, 0);
        expect_read(base + OffsetStartLo, '0, 0, 0);
        expect_read(base + OffsetStartHi, '0, 0, 0);
        expect_read(base + OffsetRetired, '0, 1, 0);
        expect_read(base + OffsetIssued, '0, 1, 0);
        expect_read(base + OffsetReplayed, '0, 1, 0);
        for (int r = 0; r < NumResources; r++) expect_read(share_address(t, r), '0, 0, 0);
      end

      // Unmapped addresses and read-only registers
      $display("[%0d] %s: unmapped addresses and read-only writes", cycle, test_name);
      foreach (UnmappedAddresses[i]) begin
        expect_read(UnmappedAddresses[i], '0, 0, 1);
        expect_write(UnmappedAddresses[i], 32'h0000_0001, 1);
      end
      expect_write(AddrId, 32'h0, 1);
      expect_write(AddrConfig, 32'h0, 1);
      expect_write(AddrVersion, 32'h0000_0201, 1);
      expect_read(AddrVersion, 32'h0000_0100, 1, 0);

      // The age limit keeps bits 7:0, then goes back to its reset value
      expect_write(AddrRenameAge, 32'hFFFF_FF05, 0);
      expect_read(AddrRenameAge, 32'd5, 1, 0);
      expect_write(AddrRenameAge, 32'd16, 0);
      expect_read(AddrRenameAge, 32'd16, 1, 0);
      expect_write(AddrThreadBase + OffsetState, 32'h2, 1);
      expect_write(AddrThreadBase + OffsetRetired, 32'h55, 1);
      expect_read(AddrId, IdValue, 1, 0);
      expect_read(AddrConfig, config_value, 1, 0);
      expect_read(AddrThreadBase + OffsetState, 32'(ThreadRunning), 1, 0);
      expect_read(AddrThreadBase + OffsetRetired, '0, 1, 0);
      for (int r = 0; r < NumResources; r++) expect_read(share_address(0, r), '0, 0, 0);
    end

    if (share_reg_test == "refused" || share_reg_test == "all") begin
      $display("[%0d] %s: refused and accepted SHARE writes", cycle, test_name);
      for (int r = 0; r < NumResources; r++) begin
        int t;
        int reset_minimum;
        int reset_cap;
        t = r % NumThreads;
        pool = int'(resource_pool(resource_e'(r)));
        reset_minimum = int'(share_reset(resource_e'(r)).minimum);
        reset_cap = int'(share_reset(resource_e'(r)).cap);

        // Minimum above the cap, cap above the pool, minimums above the pool
        expect_write(share_address(t, r), share_value(reset_cap + 1, reset_cap), 1);
        expect_write(share_address(t, r), share_value(0, pool + 1), 1);
        minimum = pool - (NumThreads - 1) * reset_minimum + 1;
        expect_write(share_address(t, r), share_value(minimum, pool), 1);
        expect_read(share_address(t, r), '0, 0, 0);

        // The edges are accepted, then the reset value is written back
        expect_write(share_address(t, r), share_value(minimum - 1, pool), 0);
        expect_read(share_address(t, r), '0, 0, 0);
        expect_write(share_address((t + 1) % NumThreads, r), share_value(reset_minimum + 1,
                                                                          reset_cap), 1);
        expect_write(share_address(t, r), share_value(0, 0), 0);
        expect_write(share_address(t, r), share_value(reset_cap, reset_cap), 0);
        expect_read(share_address(t, r), '0, 0, 0);
        expect_write(share_address(t, r), share_value(reset_minimum, reset_cap), 0);
        expect_read(share_address(t, r), '0, 0, 0);
      end
      // Bits outside the two fields are ignored
      expect_write(share_address(2, ResFq), 32'hFE00_FE00 | share_value(3, 15), 0);
      expect_read(share_address(2, ResFq), share_value(3, 15), 1, 0);

      expect_write(AddrMode, 32'h1, 0);
      expect_read(AddrMode, 32'h1, 1, 0);
      expect_write(share_address(1, ResRob), share_value(0, 300), 1);
      expect_write(share_address(1, ResRob), share_value(20, 100), 0);
      expect_read(share_address(1, ResRob), share_value(20, 100), 1, 0);
      expect_write(AddrMode, 32'h0, 0);
      expect_read(AddrMode, 32'h0, 1, 0);
      expect_write(share_address(1, ResRob), share_value(int'(share_reset(ResRob).minimum),
                                                         int'(share_reset(ResRob).cap)), 0);
    end
    $display("[%0d] %s: register test done", cycle, test_name);
  endtask

  // Print the verdict and stop
  task automatic end_test(string reason);
    bit pass;
    u_tlm.report();
    u_measure.report();
    u_share.report();
    replay_end_checks();
    check_control_end();
    ctrl_end_checks();
    $display(
        "%s: %0d cycles, %0d retire slots, %0d TLM errors, %0d status count errors, %0d compare errors, %0d testbench errors, %0d measurement errors, %0d share errors",
        test_name, cycle, retired_slots, tlm_errors, tlm_status_errors, compare_errors, tb_errors,
        measure_errors, share_errors);
    pass = (reason == "") && tlm_errors == 0 && tlm_status_errors == 0 && compare_errors == 0 &&
        tb_errors == 0 && measure_errors == 0 && share_errors == 0 && ctrl_errors == 0;

    // Status count differences do not stop a test, so name them when nothing else failed
    if (reason == "" && !pass && tlm_errors == 0 && compare_errors == 0 && tb_errors == 0 &&
        measure_errors == 0 && share_errors == 0 && ctrl_errors == 0)
      reason = "status counts";
    if (pass) $display("PASS %s", test_name);
    else $display("FAIL %s%s", test_name, (reason == "") ? "" : {" (", reason, ")"});
    $finish;
  endtask

  // Test sequence
  initial begin
    cycle = 0;
    idle_cycles = 0;
    retired_slots = 0;
    tb_errors = 0;
    finishing = 0;
    wakes = 0;
    for (int t = 0; t < NumThreads; t++) parked_cycles[t] = 0;
    irq_q = '0;
    kill_check_until = 0;
    park_check_until = 0;
    start_pending = 0;
    irq_taken = 0;
    irq_vector_pending = 0;
    irq_return_seen = 0;
    irq_pc = '0;
    irq_retired_after = 0;
    stop = hold_mask;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    rst_n = 1'b0;
    #1;
    $display("[0] %s: start, max %0d cycles, watchdog %0d, reset at %0d", test_name, max_cycles,
             watchdog_limit, reset_at);
    @(negedge clk);
    if (apb_reset_write != 0) apb_write_across_reset(apb_reset_write);
    else apply_reset(ApbResetCycles);
    if (share_first_access) share_access_after_reset();
    if (apb_after_reset) check_apb_after_reset();
    share_setup();
    replay_write_throttle();
    if (iso_thread >= 0) isolation_phases();

    // Reset once more in mid-traffic
    if (reset_at != 0) begin
      while (cycle < reset_at) @(negedge clk);
      $display("[%0d] %s: reset in mid-traffic for %0d cycles", cycle, test_name, reset_cycles);
      #(ClockPeriod / 4);
      rst_n = 1'b0;
      @(negedge clk);
      apply_reset(reset_cycles);
      if (share_first_access) share_access_after_reset();
      if (apb_after_reset) check_apb_after_reset();
      $display("[%0d] %s: out of reset", cycle, test_name);
    end

    // Wait for every program to end
    while (active == '0 || (done & active) != active || (irq_taken && !irq_return_seen) ||
           start_pending || (start_at != 0 && cycle <= start_at) || (irq_at != 0 && !irq_taken && cycle < irq_at + ControlDeadline) ||
           ctrl_pending()) begin
      @(negedge clk);
      wake_parked_threads();
      control_threads();
      share_schedule();
      reg_write_schedule();
      drained_switch_schedule();
      ctrl_order_schedule();
      full_window_schedule();
      if (!keep_going && (tlm_errors != 0 || compare_errors != 0 || tb_errors != 0 ||
                          share_errors != 0 || ctrl_errors != 0))
        end_test("errors");
    end
    $display("[%0d] %s: every program matched its reference, draining", cycle, test_name);
    finish_test();
    end_test("");
  end

  // Watchdog and cycle limit
  always @(negedge clk) begin
    if (rst_n && idle_cycles > watchdog_limit && !(finishing && (drained & active) == active)) begin
      end_test($sformatf("watchdog: no retirement for %0d cycles", idle_cycles));
    end
    if (cycle > max_cycles) end_test($sformatf("cycle limit %0d reached", max_cycles));
  end

  // The program reports its own result through tohost
  always @(posedge clk) begin
    for (int t = 0; t < NumThreads; t++) begin
      if (rst_n && tohost_valid[t] && tohost_value[t] != 64'd1) begin
        tb_fail($sformatf("thread %0d program reports failure code %0d", t, tohost_value[t] >> 1));
      end
    end
  end

endmodule
