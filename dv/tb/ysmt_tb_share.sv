// Share, static mode and fairness checks

/* verilator lint_off UNUSEDSIGNAL */
module ysmt_tb_share
  import ysmt_pkg::*;
#(
    parameter int unsigned StatusLag = 2,
    parameter int unsigned RecoveryQuiet = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    [NumThreads-1:0]            fe_valid_i,
    input count_t  [NumThreads-1:0]            fe_count_i,
    input fe_uop_t [NumThreads-1:0][Width-1:0] fe_group_i,
    input count_t  [NumThreads-1:0]            fe_accept_i,

    input flush_t       [    NumThreads-1:0] flush_i,
    input retire_t      [NumRetireSlots-1:0] retire_i,
    input cpl_t         [   NumCplPorts-1:0] cpl_i,
    input load_status_t                      load_status_i,

    input thread_status_t [NumThreads-1:0] status_i,
    input logic           [NumThreads-1:0] active_i,
    input logic           [NumThreads-1:0] done_i,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic [31:0] apb_prdata_i,
    input logic        apb_pready_i,
    input logic        apb_pslverr_i,

    output int unsigned error_count_o
);

  localparam int unsigned History = StatusLag + 3;
  localparam int unsigned CoverLag = 3;
  localparam int unsigned Settle = StatusLag + 4;
  localparam logic [11:0] AddrMode = 12'h008;
  localparam logic [11:0] AddrReplayThreshold = 12'h00C;
  localparam logic [11:0] AddrReplayDecay = 12'h010;
  localparam logic [11:0] AddrVersion = 12'h014;
  localparam logic [11:0] AddrRenameAge = 12'h018;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam int unsigned RenameAgeReset = 16;
  localparam int unsigned AgeLimitLag = 4;
  localparam int unsigned AgeWriteLag = 2;
  localparam logic [255:0] RenameAgeRefused = '0;
  localparam int unsigned AgePointerPasses = NumThreads - 1;
  localparam logic [11:0] AddrThreadBase = 12'h100;
  localparam logic [11:0] AddrShareBase = 12'h200;
  localparam int unsigned ThreadStride = 32;
  localparam int unsigned CtrlWakeBit = 1;
  localparam int unsigned RobRowUnits = 4;
  localparam int unsigned MissThrottleHold = 16;
  localparam int unsigned MissThrottleDelay = 6;
  localparam int unsigned RetireLag = 2;
  localparam int unsigned CutShortWait = 3;
  localparam int unsigned InflightSlack = 0;

  // Register model
  share_t             shares                   [  NumThreads] [    NumResources];
  bit                 static_mode;
  logic        [15:0] replay_threshold;
  logic        [15:0] replay_decay;
  logic        [ 7:0] rename_age;
  int unsigned        age_limit_history        [ AgeLimitLag];
  int unsigned        minimum_history          [  NumThreads] [    NumResources] [AgeLimitLag];
  bit                 static_history           [ AgeLimitLag];

  // Occupancy bounds
  int                 ceiling                  [  NumThreads] [    NumResources];
  longint             settle_until             [  NumThreads] [    NumResources];
  longint             cap_hits                 [  NumThreads] [    NumResources];
  longint             above_cap                [  NumThreads] [    NumResources];
  int unsigned        peak_total               [NumResources];
  int unsigned        taken_history            [  NumThreads] [         History] [NumResources + 1];

  // ROB rows from sequence numbers
  seq_t               head_seen                [  NumThreads];
  seq_t               tail_all                 [  NumThreads];
  seq_t               tail_history             [  NumThreads] [   RetireLag + 1];
  int unsigned        rob_history              [  NumThreads] [   RetireLag + 1];
  int unsigned        rob_rows                 [  NumThreads];
  int unsigned        inflight_prev            [  NumThreads];

  // Minimum guarantee
  longint             starved                  [  NumThreads];
  bit                 starve_failed            [  NumThreads];
  longint             waited                   [  NumThreads];
  longint             longest_wait             [  NumThreads];
  longint             lost_to_fewer            [  NumThreads];
  longint             cut_short_at             [  NumThreads];
  bit                 group_needs              [  NumThreads] [NumResources + 1];
  bit                 deserved_prev            [  NumThreads];
  longint             longest_starve           [  NumThreads];
  longint             uncovered_cycles         [  NumThreads];
  bit                 covered_history          [    CoverLag] [    NumResources];
  bit                 throttled                [  NumThreads];
  longint             throttled_cycles         [  NumThreads];
  longint             miss_head_since          [  NumThreads];
  longint             guard_cycles             [  NumThreads];
  longint             last_flush               [  NumThreads];
  int unsigned        running_for              [  NumThreads];
  bit                 presented_prev           [  NumThreads];
  bit                 serial_pending           [  NumThreads];
  xlen_t              serial_pc                [  NumThreads];
  longint             serial_accept            [  NumThreads];
  longint             serial_done              [  NumThreads];
  longint             starve_bound;
  bit                 trace_minimums;
  seq_t               redirect_log             [  NumThreads] [               $];

  // Age guard bound
  longint             aged_run                 [  NumThreads];
  int unsigned        aged_run_limit           [  NumThreads];
  longint             longest_aged_run         [  NumThreads];
  int unsigned        longest_aged_limit       [  NumThreads];
  longint             aged_checked             [  NumThreads];
  longint             aged_chosen;
  longint             age_written_at;
  logic        [ 7:0] age_written_from;
  int unsigned        age_floor                [  NumThreads];
  bit                 age_write_spanned        [  NumThreads];
  longint             age_write_spans;
  longint             age_write_aged;
  longint             age_writes_seen;
  longint             longest_run_after_write  [  NumThreads];

  // Static mode turned on while threads may be aged
  longint             static_switch_at;
  bit                 static_settling          [  NumThreads];
  longint             static_settle_cycles;
  longint             longest_settle_starve;
  longint             static_switches;
  longint             static_aged;
  longint             static_aged_small;
  bit                 static_aged_counted;

  // Cover points
  longint             lent_wakes;
  longint             double_flush_last_reg;
  longint             double_flush_cycles;
  longint             checkpoint_full_branches;
  string              required_covers;

  // Peak occupancy of one thread in two windows
  int                 peak_thread;
  longint             peak_alone_from;
  longint             peak_shared_from;
  longint             peak_window;
  int unsigned        peak_alone               [NumResources];
  int unsigned        peak_shared              [NumResources];

  // Serializing micro-op waits in two windows
  int                 serial_thread;
  longint             serial_alone_from;
  longint             serial_shared_from;
  longint             serial_window;
  longint             serial_extra;
  longint             serial_samples           [           2];
  longint             commit_wait              [           2];
  longint             total_wait               [           2];

  // Throughput of the other threads with one thread parked and missing
  int                 missing_thread;
  longint             missing_parked_from;
  longint             missing_running_from;
  longint             missing_window;
  real                missing_min_pct;
  longint             missing_retired          [           2];
  longint             missing_own              [           2];
  longint             missing_misses;
  longint             missing_parked_cycles;
  longint             first_done;

  longint             cycle;
  longint             cycles_since_reset;
  int unsigned        errors;
  int unsigned        max_printed;

  assign error_count_o = errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= max_printed) $display("[%0d] SHARE ERROR: %s", cycle, message);
    if (errors == max_printed + 1) $display("[%0d] SHARE: further errors not printed", cycle);
  endfunction

  function automatic string resource_name(int r);
    case (r)
      ResRob:    return "ROB";
      ResIq0:    return "IQ0";
      ResIq1:    return "IQ1";
      ResMq:     return "MQ";
      ResFq:     return "FQ";
      ResIntReg: return "int regs";
      default:   return "fp regs";
    endcase
  endfunction

  function automatic int unsigned occupancy(int t, int r);
    case (r)
      ResRob:    return rob_rows[t] * RobRowUnits;
      ResIq0:    return int'(status_i[t].iq0_count);
      ResIq1:    return int'(status_i[t].iq1_count);
      ResMq:     return int'(status_i[t].mq_count);
      ResFq:     return int'(status_i[t].fq_count);
      ResIntReg: return int'(status_i[t].int_regs);
      default:   return int'(status_i[t].fp_regs);
    endcase
  endfunction

  // Rows from a head sequence number over a number of entries, partly used rows counted whole
  function automatic int unsigned rows_from(seq_t head, int unsigned entries);
    return (int'(head) % RobRowUnits + entries + RobRowUnits - 1) / RobRowUnits;
  endfunction

  // Entries from a head to a tail sequence number, zero when the tail is older
  function automatic int unsigned seq_span(seq_t head, seq_t tail);
    int unsigned distance;
    distance = int'(seq_t'(tail - head));
    return (distance <= (1 << SeqW) / 2) ? distance : 0;
  endfunction

  // Follow the ROB rows of every thread
  // The retire port shows a commit two cycles late, so the rows are exact for two cycles ago. The
  // end is the later of the tail and the rob_count entries, which include killed entries that
  // the walk-back has not passed yet.
  function automatic void take_rob_rows();
    for (int t = 0; t < NumThreads; t++) begin
      int unsigned entries;

      // Head after the commits of two cycles ago
      for (int i = 0; i < NumRetireSlots; i++) begin
        if (retire_i[i].valid && !retire_i[i].trap && int'(retire_i[i].thread) == t) head_seen[t]++;
      end
      if (flush_i[t].valid && flush_i[t].all) head_seen[t] = flush_i[t].boundary;

      // Tail after the flushes and groups of this cycle
      if (flush_i[t].valid) tail_all[t] = flush_i[t].boundary;
      tail_all[t] += seq_t'(fe_accept_i[t]);
      for (int h = RetireLag; h > 0; h--) begin
        tail_history[t][h] = tail_history[t][h-1];
        rob_history[t][h]  = rob_history[t][h-1];
      end
      tail_history[t][0] = tail_all[t];
      rob_history[t][0] = int'(status_i[t].rob_count);

      entries = seq_span(head_seen[t], tail_history[t][RetireLag]);
      if (trace_minimums && entries > rob_history[t][RetireLag] + 2 * Width)
        $display(
            "[%0d] SHARE trace: thread %0d head %0d tail %0d span %0d rob_count %0d",
            cycle,
            t,
            head_seen[t],
            tail_history[t][RetireLag],
            entries,
            rob_history[t][RetireLag]
        );
      if (rob_history[t][RetireLag] > entries) entries = rob_history[t][RetireLag];
      rob_rows[t] = rows_from(head_seen[t], entries);
    end
  endfunction

  // Micro-ops in flight as the rename choice counts them
  function automatic int unsigned in_flight(int t);
    return int'(status_i[t].rob_count) + int'(fe_accept_i[t]) + taken_history[t][0][ResRob];
  endfunction

  // Limits in force
  function automatic share_t limit(int t, int r);
    if (static_mode) return share_static(resource_e'(r));
    return shares[t][r];
  endfunction

  // A miss-throttled thread uses its minimum as its cap
  function automatic int cap_in_force(int t, int r);
    if (throttled[t]) return int'(limit(t, r).minimum);
    return int'(limit(t, r).cap);
  endfunction

  // A thread at its ROB cap can open no further row
  function automatic bit at_cap(int t, int r, int held);
    int cap;
    cap = cap_in_force(t, r);
    if (cap == 0) return 0;
    if (r == ResRob) return held + int'(RobRowUnits) > cap;
    return held == cap;
  endfunction

  // Set every bound after a change of one limit
  function automatic void limit_changed(int t, int r);
    int cap;
    cap = cap_in_force(t, r);
    if (cap >= ceiling[t][r]) begin
      ceiling[t][r] = cap;
    end else begin
      settle_until[t][r] = cycle + Settle;
    end
  endfunction

  function automatic void reset_registers();
    for (int t = 0; t < NumThreads; t++) begin
      for (int r = 0; r < NumResources; r++) begin
        shares[t][r] = share_reset(resource_e'(r));
        ceiling[t][r] = int'(shares[t][r].cap);
        settle_until[t][r] = 0;
      end
    end
    static_mode = 0;
    replay_threshold = 16'd24;
    replay_decay = 16'd16;
    rename_age = 8'(RenameAgeReset);
    age_written_at = cycle - 2 * AgeLimitLag;
    age_written_from = rename_age;
    static_switch_at = cycle - 2 * AgeLimitLag;
    for (int h = 0; h < AgeLimitLag; h++) begin
      age_limit_history[h] = RenameAgeReset;
      static_history[h] = 0;
      for (int t = 0; t < NumThreads; t++) begin
        for (int r = 0; r < NumResources; r++) minimum_history[t][r][h] = int'(shares[t][r].minimum);
      end
    end
  endfunction

  // Answer the engine gives to a RENAME_AGE write
  function automatic bit rename_age_refused(logic [7:0] value);
    return RenameAgeRefused[value];
  endfunction

  // Shift the limits of this cycle into their histories
  // A write applies to choices from the second cycle after its access phase, so around a write
  // every check takes the value that allows the engine more.
  function automatic void take_limit_history();
    for (int h = AgeLimitLag - 1; h > 0; h--) begin
      age_limit_history[h] = age_limit_history[h-1];
      static_history[h] = static_history[h-1];
      for (int t = 0; t < NumThreads; t++) begin
        for (int r = 0; r < NumResources; r++) minimum_history[t][r][h] = minimum_history[t][r][h-1];
      end
    end
    age_limit_history[0] = rename_age;
    static_history[0] = static_mode;
    for (int t = 0; t < NumThreads; t++) begin
      for (int r = 0; r < NumResources; r++) minimum_history[t][r][0] = int'(limit(t, r).minimum);
    end
  endfunction

  // Smallest minimum of the last cycles
  function automatic int minimum_in_force(int t, int r);
    int smallest;
    smallest = minimum_history[t][r][0];
    for (int h = 1; h < AgeLimitLag; h++) begin
      if (minimum_history[t][r][h] < smallest) smallest = minimum_history[t][r][h];
    end
    return smallest;
  endfunction

  // Static mode in every one of the last cycles
  function automatic bit static_settled();
    for (int h = 0; h < AgeLimitLag; h++) begin
      if (!static_history[h]) return 0;
    end
    return 1;
  endfunction

  // Longest run of passes in progress, for stimulus that waits for an aged thread
  function automatic int unsigned longest_run_now();
    int unsigned longest;
    longest = 0;
    for (int t = 0; t < NumThreads; t++) begin
      if (aged_run[t] > longint'(longest)) longest = int'(aged_run[t]);
    end
    return longest;
  endfunction

  // Largest age limit of the last cycles, zero when any of them turned the guard off
  function automatic int unsigned age_limit_in_force();
    int unsigned largest;
    largest = 0;
    for (int h = 0; h < AgeLimitLag; h++) begin
      if (age_limit_history[h] == 0) return 0;
      if (age_limit_history[h] > largest) largest = age_limit_history[h];
    end
    return largest;
  endfunction

  function automatic void reset_threads();
    for (int h = 0; h < CoverLag; h++) begin
      for (int r = 0; r < NumResources; r++) covered_history[h][r] = 1;
    end
    for (int t = 0; t < NumThreads; t++) begin
      starved[t] = 0;
      starve_failed[t] = 0;
      waited[t] = 0;
      deserved_prev[t] = 0;
      aged_run[t] = 0;
      aged_run_limit[t] = 0;
      age_floor[t] = 0;
      age_write_spanned[t] = 0;
      static_settling[t] = 0;
      cut_short_at[t] = cycle - CutShortWait;
      for (int r = 0; r <= NumResources; r++) group_needs[t][r] = 0;
      head_seen[t] = '0;
      tail_all[t]  = '0;
      for (int h = 0; h <= RetireLag; h++) begin
        tail_history[t][h] = '0;
        rob_history[t][h]  = 0;
      end
      rob_rows[t] = 0;
      inflight_prev[t] = 0;
      throttled[t] = 0;
      miss_head_since[t] = 0;
      last_flush[t] = cycle;
      running_for[t] = 0;
      presented_prev[t] = 0;
      serial_pending[t] = 0;
      redirect_log[t].delete();
      for (int h = 0; h < History; h++) begin
        for (int r = 0; r <= NumResources; r++) taken_history[t][h][r] = 0;
      end
    end
  endfunction

  // Expected answer to a share write
  function automatic bit share_write_refused(int t, int r, share_t value);
    int minimums;
    minimums = int'(value.minimum);
    for (int other = 0; other < NumThreads; other++) begin
      if (other != t) minimums += int'(shares[other][r].minimum);
    end
    return value.minimum > value.cap || value.cap > resource_pool(
        resource_e'(r)
    ) || minimums > int'(resource_pool(
        resource_e'(r)
    ));
  endfunction

  // Check one APB access to the share, mode and throttle registers
  function automatic void take_apb();
    int offset;
    int t;
    int r;
    logic [31:0] expected;
    share_t value;
    bit refused;
    if (!(apb_psel_i && apb_penable_i && apb_pready_i)) return;

    // Version and age limit
    if (apb_paddr_i == AddrVersion) begin
      if (apb_pwrite_i && !apb_pslverr_i) fail("write of the read-only VERSION answered without an error");
      if (!apb_pwrite_i && (apb_pslverr_i || apb_prdata_i != VersionValue))
        fail($sformatf("VERSION reads %h with error %0d, expected %h", apb_prdata_i, apb_pslverr_i,
                       VersionValue));
      return;
    end
    if (apb_paddr_i == AddrRenameAge) begin
      if (apb_pwrite_i && rename_age_refused(apb_pwdata_i[7:0])) begin
        if (!apb_pslverr_i)
          fail($sformatf("RENAME_AGE write of %0d answered without an error", apb_pwdata_i[7:0]));
        else $display("[%0d] SHARE: age limit %0d refused", cycle, apb_pwdata_i[7:0]);
      end else if (apb_pslverr_i) begin
        fail($sformatf("%s of RENAME_AGE (%0d) answered with an error",
                       apb_pwrite_i ? "write" : "read", apb_pwdata_i[7:0]));
      end else if (apb_pwrite_i) begin
        age_written_from = rename_age;
        rename_age = apb_pwdata_i[7:0];
        age_written_at = cycle;
        age_writes_seen++;
        $display("[%0d] SHARE: age limit %0d, was %0d, longest run of passes in progress %0d",
                 cycle, rename_age, age_written_from, longest_run_now());
      end else if (apb_prdata_i != {24'b0, rename_age}) begin
        fail($sformatf("RENAME_AGE reads %h, expected %h", apb_prdata_i, {24'b0, rename_age}));
      end
      return;
    end

    // Mode and throttle registers
    if (apb_paddr_i == AddrMode || apb_paddr_i == AddrReplayThreshold ||
        apb_paddr_i == AddrReplayDecay) begin
      if (apb_pslverr_i)
        fail($sformatf("access to register %h answered with an error", apb_paddr_i));
      if (apb_pwrite_i) begin
        if (apb_paddr_i == AddrMode) begin
          if (static_mode != apb_pwdata_i[0]) begin
            static_mode = apb_pwdata_i[0];
            $display("[%0d] SHARE: %s mode from the next cycle, longest run of passes in progress %0d, age limit %0d",
                     cycle, static_mode ? "static" : "dynamic", longest_run_now(), rename_age);
            if (static_mode) begin
              static_switch_at = cycle;
              static_switches++;
              static_aged_counted = 0;
              for (int tt = 0; tt < NumThreads; tt++) static_settling[tt] = 1;
            end
            for (int tt = 0; tt < NumThreads; tt++) begin
              for (int rr = 0; rr < NumResources; rr++) limit_changed(tt, rr);
            end
          end
        end
        if (apb_paddr_i == AddrReplayThreshold) replay_threshold = apb_pwdata_i[15:0];
        if (apb_paddr_i == AddrReplayDecay) replay_decay = apb_pwdata_i[15:0];
      end else begin
        if (apb_paddr_i == AddrMode) expected = {31'b0, static_mode};
        else if (apb_paddr_i == AddrReplayThreshold) expected = {16'b0, replay_threshold};
        else expected = {16'b0, replay_decay};
        if (apb_prdata_i != expected)
          fail($sformatf("register %h reads %h, expected %h", apb_paddr_i, apb_prdata_i, expected));
      end
      return;
    end

    // Share registers
    if (apb_paddr_i < AddrShareBase) return;
    offset = int'(apb_paddr_i - AddrShareBase);
    t = offset / ThreadStride;
    r = (offset % ThreadStride) / 4;
    if (t >= NumThreads || r >= NumResources || apb_paddr_i[1:0] != 2'b00) begin
      if (!apb_pslverr_i)
        fail($sformatf("unmapped address %h answered without an error", apb_paddr_i));
      return;
    end
    if (apb_pwrite_i) begin
      value.minimum = apb_pwdata_i[ShareW-1:0];
      value.cap = apb_pwdata_i[16+ShareW-1:16];
      refused = share_write_refused(t, r, value);
      if (refused != apb_pslverr_i) begin
        fail($sformatf(
             "SHARE(%0d,%0d) write of minimum %0d cap %0d answered with error %0d, expected %0d",
             t,
             r,
             value.minimum,
             value.cap,
             apb_pslverr_i,
             refused
             ));
      end
      if (!refused) begin
        shares[t][r] = value;
        if (!static_mode) limit_changed(t, r);
        $display("[%0d] SHARE: thread %0d %s minimum %0d cap %0d", cycle, t, resource_name(r),
                 value.minimum, value.cap);
      end
    end else begin
      expected = '0;
      expected[ShareW-1:0] = shares[t][r].minimum;
      expected[16+ShareW-1:16] = shares[t][r].cap;
      if (apb_pslverr_i) fail($sformatf("SHARE(%0d,%0d) read answered with an error", t, r));
      if (apb_prdata_i != expected)
        fail($sformatf("SHARE(%0d,%0d) reads %h, expected %h", t, r, apb_prdata_i, expected));
    end
  endfunction

  // Resource whose minimum others hold, or -1
  function automatic int lent_resource(int t);
    for (int r = 0; r < NumResources; r++) begin
      int others;
      int reserved;
      others = 0;
      for (int other = 0; other < NumThreads; other++) begin
        if (other != t) others += int'(occupancy(other, r));
      end
      reserved = int'(limit(t, r).minimum) - int'(occupancy(t, r));
      if (reserved > 0 && int'(resource_pool(resource_e'(r))) - others < reserved) return r;
    end
    return -1;
  endfunction

  // Note which pools of the engine cover their minimums, from its partition checker
  // Its MinimumsKept assertion keeps a covered pool covered until a share or mode write or a wake.
  // A partition netlist has no checker, so every pool counts as covered, as after reset.
  function automatic void take_coverage();
`ifndef YSMT_GATE_PARTITION
    for (int h = CoverLag - 1; h > 0; h--) covered_history[h] = covered_history[h-1];
    for (int r = 0; r < NumResources; r++) begin
      covered_history[0][r] =
          ysmt_tb_top.u_engine.u_rename_dispatch.u_partition.u_props_partition.covered[r];
    end
`endif
  endfunction

  // Resource the next micro-op needs whose pool did not cover its minimums in one of the last
  // cycles, or -1
  function automatic int uncovered_resource(bit needs[NumResources + 1]);
    for (int r = 0; r < NumResources; r++) begin
      if (!needs[r]) continue;
      for (int h = 0; h < CoverLag; h++) begin
        if (!covered_history[h][r]) return r;
      end
    end
    return -1;
  endfunction

  // Thread control writes that wake a parked thread
  function automatic void take_wakes();
    int offset;
    int t;
    int r;
    if (!(apb_psel_i && apb_penable_i && apb_pwrite_i && !apb_pslverr_i)) return;
    if (apb_paddr_i < AddrThreadBase || apb_paddr_i >= AddrShareBase) return;
    offset = int'(apb_paddr_i - AddrThreadBase);
    t = offset / ThreadStride;
    if (t >= NumThreads || offset % ThreadStride != 0 || !apb_pwdata_i[CtrlWakeBit]) return;
    if (status_i[t].state != ThreadParked) return;
    r = lent_resource(t);
    if (r < 0) return;
    lent_wakes++;
    $display(
        "[%0d] SHARE: thread %0d woken while the others hold %0d of %0d %s, its minimum is %0d",
        cycle, t, total_held(r) - occupancy(t, r), resource_pool(resource_e'(r)), resource_name(r),
        limit(t, r).minimum);
  endfunction

  function automatic int unsigned total_held(int r);
    int unsigned total;
    total = 0;
    for (int t = 0; t < NumThreads; t++) total += occupancy(t, r);
    return total;
  endfunction

  // Check the caps
  function automatic void check_caps();
    for (int r = 0; r < NumResources; r++) begin
      int unsigned total;
      total = 0;
      for (int t = 0; t < NumThreads; t++) begin
        int held;
        int cap;
        held = int'(occupancy(t, r));
        cap  = cap_in_force(t, r);
        total += held;
        if (held > ceiling[t][r]) begin
          fail($sformatf(
               "thread %0d holds %0d %s, cap %0d (bound %0d)",
               t,
               held,
               resource_name(
                   r
               ),
               cap,
               ceiling[t][r]
               ));
          ceiling[t][r] = held;
        end
        if (at_cap(t, r, held)) cap_hits[t][r]++;
        if (held > cap) above_cap[t][r]++;
        // Lower the bound to what is held once a lowered cap has settled
        if (cycle >= settle_until[t][r] && held < ceiling[t][r])
          ceiling[t][r] = (held > cap) ? held : cap;
      end
      if (total > peak_total[r]) peak_total[r] = total;
    end
  endfunction

  // Follow the miss throttle
  function automatic void take_throttle();
    for (int t = 0; t < NumThreads; t++) begin
      seq_t head;
      bit   miss_head;
      if (status_i[t].miss_throttled != throttled[t]) begin
        throttled[t] = status_i[t].miss_throttled;
        for (int r = 0; r < NumResources; r++) limit_changed(t, r);
      end
      if (throttled[t]) throttled_cycles[t]++;
      head = ysmt_tb_top.u_tlm.head_seq[t];
      miss_head = ysmt_tb_top.u_tlm.live_count[t] != 0 &&
          ysmt_tb_top.u_tlm.entries[t][head].uop.uop_class == UopLoad &&
          ysmt_tb_top.u_tlm.entries[t][head].status_seen &&
          ysmt_tb_top.u_tlm.entries[t][head].last_status == LoadMiss &&
          !ysmt_tb_top.u_tlm.entries[t][head].completed &&
          !ysmt_tb_top.u_tlm.entries[t][head].killed;
      if (!miss_head) miss_head_since[t] = 0;
      else if (miss_head_since[t] == 0) miss_head_since[t] = cycle;
      if (miss_head && cycle - miss_head_since[t] == MissThrottleDelay && !throttled[t]) begin
        fail($sformatf(
             "thread %0d not miss-throttled %0d cycles after a missed load reached its head",
             t,
             MissThrottleDelay
             ));
      end
    end
  endfunction

  // Resources of one micro-op, store credits last
  function automatic void uop_needs(fe_uop_t uop, output bit needs[NumResources + 1]);
    reg_class_e dst;
    for (int r = 0; r <= NumResources; r++) needs[r] = 0;
    needs[ResRob] = 1;
    if (uop.exception) return;
    if (uop.serialize && uop.uop_class != UopNone) needs[ResIq0] = 1;
    else begin
      case (uop.uop_class)
        UopAlu: begin
          needs[ResIq0] = 1;
          needs[ResIq1] = 1;
        end
        UopBranch:         needs[ResIq0] = 1;
        UopMul, UopDiv:    needs[ResIq1] = 1;
        UopLoad, UopStore: needs[ResMq] = 1;
        UopFp:             needs[ResFq] = 1;
        default:           ;
      endcase
    end
    if (uop.uop_class == UopStore) needs[NumResources] = 1;
    dst = uop.dst_class;
    if (dst == RegInt && uop.dst == 0) dst = RegNone;
    if (dst == RegInt) needs[ResIntReg] = 1;
    if (dst == RegFp) needs[ResFpReg] = 1;
  endfunction

  // A thread with no more micro-ops in flight that was renamed, or that may have been chosen and
  // lost its group to its own mispredict or flush or to a wrong guess after a whole group
  function automatic bit chosen_before(int t);
    for (int other = 0; other < NumThreads; other++) begin
      bit lost;
      if (other == t || inflight_prev[other] > inflight_prev[t] + InflightSlack) continue;
      if (fe_accept_i[other] != 0) return 1;
      lost = flush_i[other].valid || (cpl_i[PortAluBr].valid && cpl_i[PortAluBr].mispredict &&
                                      int'(cpl_i[PortAluBr].thread) == other);
      for (int r = 0; r <= NumResources; r++) lost |= group_needs[other][r];
      if (fe_accept_i == '0 && lost) return 1;
    end
    return 0;
  endfunction

  // Check the minimum guarantee
  // The choice is made a cycle ahead, so a cycle counts only when the thread also qualified in
  // the cycle before.
  function automatic void check_minimums();
    int winner;
    winner = -1;
    for (int t = 0; t < NumThreads; t++) begin
      if (fe_accept_i[t] != 0) winner = t;
    end
    for (int t = 0; t < NumThreads; t++) begin
      bit deserves;
      bit needs[NumResources + 1];
      int recent[NumResources + 1];
      fe_uop_t first;
      seq_t tail;
      int unsigned rob_held;
      bit under_rob;
      int unsigned age_limit;
      int unsigned run_bound;
      longint bound;
      bit settling;

      for (int r = 0; r <= NumResources; r++) begin
        recent[r] = 0;
        for (int h = 0; h < History; h++) recent[r] += int'(taken_history[t][h][r]);
      end
      running_for[t] = (status_i[t].state == ThreadRunning) ? running_for[t] + 1 : 0;

      // After a whole group the choice goes by the resources that group needed
      first = fe_group_i[t][0];
      uop_needs(first, needs);
      for (int r = 0; r <= NumResources; r++) needs[r] |= group_needs[t][r];
      deserves = fe_valid_i[t] && presented_prev[t] && running_for[t] > StatusLag &&
          cycles_since_reset > 16 && cycle - last_flush[t] > RecoveryQuiet && !serial_pending[t] &&
          !(first.serialize && !first.exception) && redirect_log[t].size() < RedirectLogDepth &&
          int'(status_i[t].rob_count) <= int'(ysmt_tb_top.u_tlm.live_count[t]) &&
          cycle - cut_short_at[t] >= CutShortWait;

      // ROB rows up to the groups taken before this cycle
      // The head is taken after the commits of two cycles ago, because the engine may still
      // count a row freed in the cycle before R1 as held.
      tail = tail_all[t] - seq_t'(fe_accept_i[t]);
      rob_held = rows_from(head_seen[t], seq_span(head_seen[t], tail)) * RobRowUnits;
      if (int'(tail) % RobRowUnits == 0) rob_held += RobRowUnits;
      if (rob_held > minimum_in_force(t, ResRob)) deserves = 0;
      for (int r = ResIq0; r < NumResources; r++) begin
        if (needs[r] && int'(occupancy(t, r)) + recent[r] + 1 > minimum_in_force(t, r))
          deserves = 0;
      end

      // A pool that does not cover the minimums, after a wake or a share or mode write, recovers
      // as the threads drain
      if (deserves && uncovered_resource(needs) >= 0) begin
        if (fe_accept_i[t] == 0) uncovered_cycles[t]++;
        deserves = 0;
      end
      if (needs[NumResources] &&
          ysmt_tb_top.u_tlm.sq_held[t] + recent[NumResources] + 1 > int'(SqEntries))
        deserves = 0;

      // Count the passes of a thread under its ROB minimum against the age guard's bound
      // The run restarts whenever the guard may have been off, so it never counts more passes
      // than the engine's age. Around a write of the limit the bound is the larger value. From
      // the first choice that uses a new limit, a run that began before it is bounded by the new
      // limit or by its passes at that choice, whichever is larger, because an age that already
      // reaches the new limit is aged at once.
      under_rob = inflight_prev[t] < minimum_in_force(t, ResRob);
      age_limit = age_limit_in_force();
      if (fe_accept_i[t] != 0 && !static_mode && aged_run_limit[t] != 0 &&
          aged_run[t] >= longint'(aged_run_limit[t]))
        aged_chosen++;
      if (fe_accept_i[t] != 0 || !deserves || !deserved_prev[t] || !under_rob || age_limit == 0)
      begin
        aged_run[t] = 0;
        aged_run_limit[t] = age_limit;
        age_floor[t] = 0;
        age_write_spanned[t] = 0;
      end else begin
        aged_run[t]++;
        aged_checked[t]++;
        if (age_limit > aged_run_limit[t]) aged_run_limit[t] = age_limit;
        run_bound = aged_run_limit[t];
        if (cycle > age_written_at + AgeWriteLag) begin
          run_bound = (age_floor[t] > int'(rename_age)) ? age_floor[t] : int'(rename_age);
          if (age_write_spanned[t]) begin
            age_write_spans++;
            if (age_floor[t] >= int'(rename_age) || age_floor[t] >= int'(age_written_from))
              age_write_aged++;
            age_write_spanned[t] = 0;
          end
        end
        if (aged_run[t] > longest_aged_run[t]) begin
          longest_aged_run[t]   = aged_run[t];
          longest_aged_limit[t] = run_bound;
        end
        if (cycle > age_written_at + AgeWriteLag && cycle <= age_written_at + 64 &&
            aged_run[t] > longest_run_after_write[t])
          longest_run_after_write[t] = aged_run[t];
        if (aged_run[t] == longint'(run_bound + AgePointerPasses + 1)) begin
          fail($sformatf(
               "thread %0d under its ROB minimum (%0d in flight, minimum %0d) passed over in %0d choices in a row, age limit %0d (bound %0d)",
               t,
               inflight_prev[t],
               minimum_in_force(t, ResRob),
               aged_run[t],
               run_bound,
               run_bound + AgePointerPasses
               ));
        end
      end

      // Passes at the first choice that uses a new limit
      if (cycle == age_written_at + AgeWriteLag) begin
        age_floor[t] = int'(aged_run[t]);
        age_write_spanned[t] = aged_run[t] != 0 && age_written_from != rename_age;
      end

      // Ages are kept across a switch to static mode until the thread is renamed or ineligible
      if (!static_mode) static_settling[t] = 0;
      else if (cycle > static_switch_at + AgeWriteLag &&
               (fe_accept_i[t] != 0 || !fe_valid_i[t] || status_i[t].state != ThreadRunning ||
                flush_i[t].valid))
        static_settling[t] = 0;

      // Count the cycles in which the thread is passed over
      // In dynamic mode a thread with no more micro-ops in flight may win the choice, so such a
      // cycle ends the count. Static mode rotates, so every other winner counts.
      if (fe_accept_i[t] != 0 || !deserves || !deserved_prev[t]) begin
        starved[t] = 0;
        starve_failed[t] = 0;
        waited[t]  = 0;
      end else begin
        waited[t]++;
        if (waited[t] > longest_wait[t]) longest_wait[t] = waited[t];
        if (!static_settled() && chosen_before(t)) begin
          starved[t] = 0;
          starve_failed[t] = 0;
          lost_to_fewer[t]++;
        end else begin
          starved[t]++;
          guard_cycles[t]++;

          // Threads aged in dynamic mode may still go ahead after a switch to static mode
          settling = 0;
          for (int other = 0; other < NumThreads; other++) settling |= static_settling[other];
          bound = starve_bound;
          if (static_mode && settling) begin
            bound += AgePointerPasses;
            if (starved[t] > starve_bound) static_settle_cycles++;
            if (starved[t] > longest_settle_starve) longest_settle_starve = starved[t];
          end
          if (trace_minimums)
            $display(
                "[%0d] SHARE trace: thread %0d passed over %0d, winner %0d, in flight %0d against %0d",
                cycle,
                t,
                starved[t],
                winner,
                winner >= 0 ? inflight_prev[winner] : 0,
                inflight_prev[t]
            );
          if (!(static_mode && settling) && starved[t] > longest_starve[t])
            longest_starve[t] = starved[t];
          if (starved[t] > bound && !starve_failed[t]) begin
            starve_failed[t] = 1;
            fail($sformatf(
                 "thread %0d below its minimums (rob %0d iq %0d %0d mq %0d fq %0d int %0d fp %0d) not renamed for %0d cycles",
                 t,
                 status_i[t].rob_count,
                 status_i[t].iq0_count,
                 status_i[t].iq1_count,
                 status_i[t].mq_count,
                 status_i[t].fq_count,
                 status_i[t].int_regs,
                 status_i[t].fp_regs,
                 starved[t]
                 ));
          end
        end
      end
      deserved_prev[t]  = deserves;
      presented_prev[t] = fe_valid_i[t];
    end
    for (int t = 0; t < NumThreads; t++) inflight_prev[t] = in_flight(t);

    // A thread aged at one of the first choices after a switch to static mode
    // Only a limit of three or more counts, because below it threads are aged in static mode too.
    if (cycle > static_switch_at && cycle <= static_switch_at + AgeWriteLag &&
        age_limit_in_force() != 0 && !static_aged_counted) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (aged_run[t] >= longint'(age_limit_in_force())) begin
          if (age_limit_in_force() >= AgePointerPasses) static_aged++;
          else static_aged_small++;
          static_aged_counted = 1;
          $display("[%0d] SHARE: thread %0d aged after %0d passes at a choice after the switch to static mode, age limit %0d",
                   cycle, t, aged_run[t], age_limit_in_force());
          break;
        end
      end
    end
  endfunction

  // A prefix that ended before a micro-op that the branch and serializing rules would let in
  function automatic bit cut_by_allowance(int t);
    int taken;
    fe_uop_t next;
    taken = int'(fe_accept_i[t]);
    if (taken == 0 || taken >= int'(fe_count_i[t]) || taken >= Width) return 0;
    next = fe_group_i[t][taken];
    if (next.serialize && !next.exception) return 0;
    for (int i = 0; i < taken; i++) begin
      if (fe_group_i[t][i].serialize && !fe_group_i[t][i].exception) return 0;
      if (fe_group_i[t][i].branch && next.branch) return 0;
    end
    return 1;
  endfunction

  // Record the groups taken
  function automatic void take_accepts();
    for (int t = 0; t < NumThreads; t++) begin
      if (cut_by_allowance(t)) cut_short_at[t] = cycle;
      for (int r = 0; r <= NumResources; r++) group_needs[t][r] = 0;
      if (fe_accept_i[t] != 0 && fe_valid_i[t] && fe_accept_i[t] == fe_count_i[t]) begin
        for (int i = 0; i < int'(fe_accept_i[t]) && i < Width; i++) begin
          bit taken_needs[NumResources + 1];
          uop_needs(fe_group_i[t][i], taken_needs);
          for (int r = 0; r <= NumResources; r++) group_needs[t][r] |= taken_needs[r];
        end
      end
      for (int h = History - 1; h > 0; h--) taken_history[t][h] = taken_history[t][h-1];
      for (int r = 0; r <= NumResources; r++) taken_history[t][0][r] = 0;
      for (int i = 0; i < int'(fe_accept_i[t]) && i < Width; i++) begin
        bit needs[NumResources + 1];
        fe_uop_t uop;
        uop = fe_group_i[t][i];
        uop_needs(uop, needs);
        for (int r = 0; r <= NumResources; r++) taken_history[t][0][r] += needs[r];
        if (uop.serialize && !uop.exception) begin
          serial_pending[t] = 1;
          serial_pc[t] = uop.pc;
          serial_accept[t] = cycle;
          serial_done[t] = 0;
        end
        if (uop.branch) count_checkpoints(t);
      end
    end
  endfunction

  // A branch renamed while its thread already has as many branches unresolved as it may hold
  // checkpoints: eight, and in static mode the checkpoints divided among the threads, at most eight
  function automatic void count_checkpoints(int t);
    int   unresolved;
    seq_t seq;
    bit   shared;
    unresolved = 0;
    seq = ysmt_tb_top.u_tlm.head_seq[t];
    for (int n = 0; n < int'(ysmt_tb_top.u_tlm.live_count[t]); n++) begin
      if (ysmt_tb_top.u_tlm.entries[t][seq].uop.branch && !ysmt_tb_top.u_tlm.entries[t][seq].killed &&
          !ysmt_tb_top.u_tlm.entries[t][seq].completed)
        unresolved++;
      seq++;
    end
    shared = static_mode;
    for (int r = 0; r < NumResources; r++) begin
      if (shares[t][r] != share_reset(resource_e'(r))) shared = 1;
    end
    if (unresolved >= ysmt_tb_top.u_tlm.cp_limit(static_mode) && shared) checkpoint_full_branches++;
  endfunction

  // Two flushes in one cycle while a third thread takes integer registers at the pool limit
  function automatic void count_double_flush();
    int flushing;
    int unsigned int_total;
    int taker;
    int int_taken;
    flushing = 0;
    int_total = 0;
    taker = -1;
    int_taken = 0;
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_i[t].valid) flushing++;
      int_total += status_i[t].int_regs;
      if (!flush_i[t].valid && fe_accept_i[t] != 0) begin
        taker = t;
        for (int i = 0; i < int'(fe_accept_i[t]) && i < Width; i++) begin
          bit needs[NumResources + 1];
          uop_needs(fe_group_i[t][i], needs);
          int_taken += needs[ResIntReg];
        end
      end
    end
    if (flushing < 2) return;
    double_flush_cycles++;
    if (taker < 0 || int_taken == 0 || int_total + Width < IntSpare) begin
      // Show what the other threads did in a cycle with two flushes that missed the point
      if (double_flush_cycles <= 10) begin
        string groups;
        groups = "";
        for (int t = 0; t < NumThreads; t++) begin
          groups = {groups, $sformatf(" t%0d %s%0d of %0d taken, %0d integer registers;", t,
                                      flush_i[t].valid ? "flushes, " : "", fe_accept_i[t],
                                      fe_valid_i[t] ? fe_count_i[t] : count_t'(0), status_i[t].int_regs)};
        end
        $display("[%0d] SHARE: two flushes, %0d of %0d integer registers in flight:%s", cycle,
                 int_total, IntSpare, groups);
      end
      return;
    end
    double_flush_last_reg++;
    if (double_flush_last_reg <= 10)
      $display(
          "[%0d] SHARE: two threads flush while thread %0d takes %0d integer registers, %0d of %0d in flight",
          cycle,
          taker,
          int_taken,
          int_total,
          IntSpare
      );
  endfunction

  function automatic bit in_window(longint from, longint window);
    return window != 0 && cycle >= from && cycle < from + window;
  endfunction

  // Model the redirect log
  function automatic void take_redirect_log();
    for (int t = 0; t < NumThreads; t++) begin
      seq_t kept[$];
      if (flush_i[t].valid) begin
        if (flush_i[t].all) begin
          redirect_log[t].delete();
        end else begin
          kept.delete();
          foreach (redirect_log[t][i]) begin
            if (!seq_killed(flush_i[t], redirect_log[t][i])) kept.push_back(redirect_log[t][i]);
          end
          redirect_log[t] = kept;
          redirect_log[t].push_back(flush_i[t].boundary - 1'b1);
        end
      end
      while (redirect_log[t].size() != 0 &&
             (!ysmt_tb_top.u_tlm.entries[t][redirect_log[t][0]].live ||
              ysmt_tb_top.u_tlm.entries[t][redirect_log[t][0]].killed))
      void'(redirect_log[t].pop_front());
    end
  endfunction

  // Commit wait of serializing micro-ops
  function automatic void take_serial();
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_i[t].valid) begin
        serial_pending[t] = 0;
        last_flush[t] = cycle;
      end
    end
    take_redirect_log();
    if (cpl_i[PortAluBr].valid && serial_pending[cpl_i[PortAluBr].thread] &&
        serial_done[cpl_i[PortAluBr].thread] == 0)
      serial_done[cpl_i[PortAluBr].thread] = cycle;
    for (int i = 0; i < NumRetireSlots; i++) begin
      int t;
      if (!retire_i[i].valid) continue;
      t = int'(retire_i[i].thread);
      if (!serial_pending[t] || retire_i[i].pc != serial_pc[t]) continue;
      serial_pending[t] = 0;
      if (t != serial_thread || serial_done[t] == 0) continue;
      for (int w = 0; w < 2; w++) begin
        if (!in_window(w == 0 ? serial_alone_from : serial_shared_from, serial_window)) continue;
        serial_samples[w]++;
        if (cycle - serial_done[t] > commit_wait[w]) commit_wait[w] = cycle - serial_done[t];
        if (cycle - serial_accept[t] > total_wait[w]) total_wait[w] = cycle - serial_accept[t];
      end
    end
  endfunction

  // Peaks and throughput in the measurement windows
  function automatic void take_windows();
    if (peak_thread >= 0) begin
      for (int r = 0; r < NumResources; r++) begin
        int unsigned held;
        held = occupancy(peak_thread, r);
        if (in_window(peak_alone_from, peak_window) && held > peak_alone[r]) peak_alone[r] = held;
        if (in_window(peak_shared_from, peak_window) && held > peak_shared[r])
          peak_shared[r] = held;
      end
    end
    if (missing_thread >= 0) begin
      if (in_window(
              missing_parked_from, missing_window
          ) && status_i[missing_thread].state == ThreadParked)
        missing_parked_cycles++;
      if (in_window(
              missing_running_from, missing_window
          ) && load_status_i.valid && int'(load_status_i.thread) == missing_thread &&
              load_status_i.status == LoadMiss)
        missing_misses++;
      for (int i = 0; i < NumRetireSlots; i++) begin
        if (!retire_i[i].valid || retire_i[i].trap) continue;
        for (int w = 0; w < 2; w++) begin
          if (!in_window(w == 0 ? missing_parked_from : missing_running_from, missing_window))
            continue;
          if (int'(retire_i[i].thread) == missing_thread) missing_own[w]++;
          else missing_retired[w]++;
        end
      end
    end
    if (first_done == 0 && (done_i & active_i) != '0) first_done = cycle;
  endfunction

  // Settings
  initial begin
    string text;
    cycle = 0;
    cycles_since_reset = 0;
    errors = 0;
    lent_wakes = 0;
    aged_chosen = 0;
    age_write_spans = 0;
    age_write_aged = 0;
    age_writes_seen = 0;
    static_settle_cycles = 0;
    longest_settle_starve = 0;
    static_switches = 0;
    static_aged = 0;
    static_aged_small = 0;
    static_aged_counted = 0;
    double_flush_last_reg = 0;
    double_flush_cycles = 0;
    checkpoint_full_branches = 0;
    first_done = 0;
    if (!$value$plusargs("share_max_printed=%d", max_printed)) max_printed = 20;
    if (!$value$plusargs("share_starve_bound=%d", starve_bound)) starve_bound = NumThreads;
    trace_minimums = $test$plusargs("share_trace");
    if (!$value$plusargs("share_cover=%s", required_covers)) required_covers = "";
    if (!$value$plusargs("peak_thread=%d", peak_thread)) peak_thread = -1;
    if (!$value$plusargs("peak_alone_from=%d", peak_alone_from)) peak_alone_from = 0;
    if (!$value$plusargs("peak_shared_from=%d", peak_shared_from)) peak_shared_from = 0;
    if (!$value$plusargs("peak_window=%d", peak_window)) peak_window = 0;
    if (!$value$plusargs("serial_thread=%d", serial_thread)) serial_thread = -1;
    if (!$value$plusargs("serial_alone_from=%d", serial_alone_from)) serial_alone_from = 0;
    if (!$value$plusargs("serial_shared_from=%d", serial_shared_from)) serial_shared_from = 0;
    if (!$value$plusargs("serial_window=%d", serial_window)) serial_window = 0;
    if (!$value$plusargs("serial_extra=%d", serial_extra)) serial_extra = CommitPassLimit;
    if (!$value$plusargs("missing_thread=%d", missing_thread)) missing_thread = -1;
    if (!$value$plusargs("missing_parked_from=%d", missing_parked_from)) missing_parked_from = 0;
    if (!$value$plusargs("missing_running_from=%d", missing_running_from)) missing_running_from = 0;
    if (!$value$plusargs("missing_window=%d", missing_window)) missing_window = 0;
    missing_min_pct = 85.0;
    if ($value$plusargs("missing_min_pct=%s", text)) missing_min_pct = text.atoreal();
    for (int r = 0; r < NumResources; r++) begin
      peak_alone[r]  = 0;
      peak_shared[r] = 0;
      peak_total[r]  = 0;
      for (int t = 0; t < NumThreads; t++) begin
        cap_hits[t][r]  = 0;
        above_cap[t][r] = 0;
      end
    end
    for (int w = 0; w < 2; w++) begin
      serial_samples[w] = 0;
      commit_wait[w] = 0;
      total_wait[w] = 0;
      missing_retired[w] = 0;
      missing_own[w] = 0;
    end
    missing_misses = 0;
    missing_parked_cycles = 0;
    for (int t = 0; t < NumThreads; t++) begin
      longest_starve[t] = 0;
      longest_wait[t] = 0;
      lost_to_fewer[t] = 0;
      guard_cycles[t] = 0;
      longest_aged_run[t] = 0;
      longest_aged_limit[t] = 0;
      longest_run_after_write[t] = 0;
      aged_checked[t] = 0;
      uncovered_cycles[t] = 0;
      throttled_cycles[t] = 0;
    end
    reset_registers();
    reset_threads();
  end

  // Step once per cycle
  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      cycles_since_reset = 0;
      reset_registers();
      reset_threads();
    end else begin
      cycles_since_reset++;
      take_rob_rows();
      take_wakes();
      take_throttle();
      check_caps();
      take_serial();
      take_limit_history();
      take_coverage();
      check_minimums();
      count_double_flush();
      take_accepts();
      take_windows();
      take_apb();
    end
  end

  // A required cover point that was never reached fails the test
  function automatic void require_cover(string name, longint count);
    string list;
    list = {",", required_covers, ","};
    for (int i = 0; i + name.len() + 2 <= list.len(); i++) begin
      if (list.substr(i, i + name.len() + 1) == {",", name, ","}) begin
        if (count == 0) fail($sformatf("cover point %s never reached", name));
        return;
      end
    end
  endfunction

  function automatic void require_caps();
    int t;
    int r;
    string list;
    string item;
    int start;
    list  = {required_covers, ","};
    start = 0;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] != ",") continue;
      item  = list.substr(start, i - 1);
      start = i + 1;
      if ($sscanf(item, "cap:%d:%d", t, r) == 2 && t < NumThreads && r < NumResources) begin
        if (cap_hits[t][r] == 0)
          fail($sformatf(
               "cover point %s never reached: thread %0d never held its cap of %s",
               item,
               t,
               resource_name(
                   r
               )
               ));
      end else if ($sscanf(
              item, "above:%d:%d", t, r
          ) == 2 && t < NumThreads && r < NumResources) begin
        if (above_cap[t][r] == 0)
          fail($sformatf(
               "cover point %s never reached: thread %0d never held more than a lowered cap of %s",
               item,
               t,
               resource_name(
                   r
               )
               ));
      end
    end
  endfunction

  // Report and check the windows
  function automatic void report();
    for (int t = 0; t < NumThreads; t++) begin
      string line;
      if (!active_i[t]) continue;
      line = "";
      for (int r = 0; r < NumResources; r++) begin
        line = {
          line, $sformatf(" %s %0d/%0d", resource_name(r), limit(t, r).minimum, limit(t, r).cap)
        };
      end
      $display("SHARE thread %0d limits at the end (minimum/cap):%s", t, line);
      line = "";
      for (int r = 0; r < NumResources; r++) begin
        line = {line, $sformatf(" %s %0d", resource_name(r), cap_hits[t][r])};
      end
      $display("SHARE thread %0d cycles at its cap:%s", t, line);
      line = "";
      for (int r = 0; r < NumResources; r++) begin
        line = {line, $sformatf(" %s %0d", resource_name(r), above_cap[t][r])};
      end
      $display("SHARE thread %0d cycles above its cap in force:%s", t, line);
      $display(
          "SHARE thread %0d: %0d cycles below its minimums and passed over, longest run %0d (bound %0d), %0d cycles lost to a thread with no more in flight, longest wait %0d, %0d cycles waiting for an uncovered pool, %0d cycles miss-throttled",
          t, guard_cycles[t], longest_starve[t], starve_bound, lost_to_fewer[t], longest_wait[t],
          uncovered_cycles[t], throttled_cycles[t]);
      $display(
          "SHARE thread %0d age guard: %0d passes under its ROB minimum checked, longest run %0d (age limit %0d, bound %0d), longest run within 64 cycles after a limit write %0d",
          t, aged_checked[t], longest_aged_run[t], longest_aged_limit[t],
          longest_aged_limit[t] + AgePointerPasses, longest_run_after_write[t]);
    end
    $display("SHARE cover: %0d threads renamed after passes that reached the age limit", aged_chosen);
    require_cover("aged_chosen", aged_chosen);
    $display(
        "SHARE cover: %0d age limit writes, %0d runs of passes across a change of the limit, %0d of them aged at the first choice under the new limit",
        age_writes_seen, age_write_spans, age_write_aged);
    require_cover("age_write_aged", age_write_aged);
    $display(
        "SHARE cover: %0d switches to static mode, %0d with a thread aged at a first static choice under a limit of %0d or more and %0d under a smaller limit, %0d passes beyond the minimum bound while ages from dynamic mode were kept (longest run %0d, bound %0d)",
        static_switches, static_aged, AgePointerPasses, static_aged_small, static_settle_cycles,
        longest_settle_starve, starve_bound + AgePointerPasses);
    require_cover("static_aged", static_aged);
    $display(
        "SHARE cover: %0d wakes with shares lent out, %0d double flushes with integer registers taken at the pool limit, %0d branches renamed behind as many unresolved as their checkpoint limit under shares",
        lent_wakes, double_flush_last_reg, checkpoint_full_branches);
    require_cover("lent_wake", lent_wakes);
    require_cover("double_flush_last_reg", double_flush_last_reg);
    require_cover("checkpoint_exhaustion", checkpoint_full_branches);
    if (missing_thread >= 0) require_cover("miss_throttle", throttled_cycles[missing_thread]);
    require_caps();

    if (peak_thread >= 0 && peak_window != 0) begin
      for (int r = 0; r < NumResources; r++) begin
        $display(
            "MEASURE peak %s of thread %0d: %0d with the others idle, %0d with them running (cap %0d)",
            resource_name(r), peak_thread, peak_alone[r], peak_shared[r], limit(peak_thread, r
            ).cap);
        if (peak_alone[r] != peak_shared[r])
          fail($sformatf(
               "thread %0d peak %s differs: %0d alone, %0d shared",
               peak_thread,
               resource_name(
                   r
               ),
               peak_alone[r],
               peak_shared[r]
               ));
      end
      if (first_done != 0 && first_done < peak_shared_from + peak_window)
        fail($sformatf(
             "peak window ends in cycle %0d, the first program ended in %0d",
             peak_shared_from + peak_window,
             first_done
             ));
    end

    if (serial_thread >= 0 && serial_window != 0) begin
      $display(
          "MEASURE serializing micro-ops of thread %0d alone: %0d, longest commit wait %0d, longest accept to retire %0d",
          serial_thread, serial_samples[0], commit_wait[0], total_wait[0]);
      $display(
          "MEASURE serializing micro-ops of thread %0d shared: %0d, longest commit wait %0d, longest accept to retire %0d (bound %0d more than alone)",
          serial_thread, serial_samples[1], commit_wait[1], total_wait[1], serial_extra);
      if (serial_samples[0] == 0 || serial_samples[1] == 0)
        fail("no serializing micro-op retired in a window");
      else if (commit_wait[1] > commit_wait[0] + serial_extra)
        fail($sformatf(
             "commit wait %0d with three streaming threads, %0d alone, bound %0d more",
             commit_wait[1],
             commit_wait[0],
             serial_extra
             ));
      if (first_done != 0 && first_done < serial_shared_from + serial_window)
        fail($sformatf(
             "serial window ends in cycle %0d, the first program ended in %0d",
             serial_shared_from + serial_window,
             first_done
             ));
    end

    if (missing_thread >= 0 && missing_window != 0) begin
      real ratio;
      ratio = (missing_retired[0] > 0) ?
          100.0 * real'(missing_retired[1]) / real'(missing_retired[0]) : 0.0;
      $display(
          "MEASURE other threads with thread %0d parked (cycles %0d to %0d): %0d retired, %0.3f per cycle",
          missing_thread, missing_parked_from, missing_parked_from + missing_window,
          missing_retired[0], real'(missing_retired[0]) / real'(missing_window));
      $display(
          "MEASURE other threads with thread %0d missing (cycles %0d to %0d): %0d retired, %0.3f per cycle, thread %0d retired %0d with %0d misses",
          missing_thread, missing_running_from, missing_running_from + missing_window,
          missing_retired[1], real'(missing_retired[1]) / real'(missing_window), missing_thread,
          missing_own[1], missing_misses);
      $display("MEASURE fairness with a missing thread: the others keep %0.1f%% (target %0.1f%%)",
               ratio, missing_min_pct);
      if (missing_parked_cycles != missing_window)
        fail($sformatf(
             "thread %0d parked for %0d of the %0d cycles of the first window",
             missing_thread,
             missing_parked_cycles,
             missing_window
             ));
      if (missing_own[1] == 0 || missing_misses == 0)
        fail($sformatf(
             "thread %0d retired %0d with %0d misses in the second window",
             missing_thread,
             missing_own[1],
             missing_misses
             ));
      if (first_done != 0 && first_done < missing_running_from + missing_window)
        fail($sformatf(
             "missing-thread window ends in cycle %0d, the first program ended in %0d",
             missing_running_from + missing_window,
             first_done
             ));
      else if (ratio < missing_min_pct)
        fail($sformatf("the other threads keep %0.1f%% of their throughput", ratio));
    end
    $display("SHARE errors: %0d", errors);
  endfunction

endmodule
/* verilator lint_on UNUSEDSIGNAL */
