// Throughput and fairness measurement

/* verilator lint_off UNUSEDSIGNAL */
module ysmt_tb_measure
  import ysmt_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input count_t  [    NumThreads-1:0]         fe_accept_i,
    input retire_t [NumRetireSlots-1:0]         retire_i,
    input logic    [    NumThreads-1:0]         active_i,
    input logic    [    NumThreads-1:0]         done_i,
    output int unsigned                         error_count_o
);

  // Settings, cycles counted from the start of simulation
  longint rename_from;
  longint rename_window;
  real    rename_target;
  longint fair_from;
  longint fair_window;
  real    fair_tolerance_pct;
  int     rate_thread;
  longint alone_from;
  longint shared_from;
  longint rate_window;
  real    rate_min_pct;

  // Counts
  longint cycle;
  longint first_done;
  longint renamed_total;
  longint renamed_alone;
  longint renamed_shared;
  longint retired_alone;
  longint retired_shared;
  longint fair_retired[NumThreads];
  bit     retire_rate;
  longint thread_retired[NumThreads];
  longint thread_done_at[NumThreads];
  int unsigned errors;

  assign error_count_o = errors;

  // Read the windows, a zero window measures nothing
  initial begin
    string text;
    cycle = 0;
    first_done = 0;
    errors = 0;
    renamed_total = 0;
    renamed_alone = 0;
    renamed_shared = 0;
    retired_alone = 0;
    retired_shared = 0;
    for (int t = 0; t < NumThreads; t++) begin
      fair_retired[t] = 0;
      thread_retired[t] = 0;
      thread_done_at[t] = 0;
    end
    retire_rate = $test$plusargs("retire_rate");
    if (!$value$plusargs("rename_from=%d", rename_from)) rename_from = 1000;
    if (!$value$plusargs("rename_window=%d", rename_window)) rename_window = 0;
    rename_target = 3.5;
    if ($value$plusargs("rename_target=%s", text)) rename_target = text.atoreal();
    if (!$value$plusargs("fair_from=%d", fair_from)) fair_from = 1000;
    if (!$value$plusargs("fair_window=%d", fair_window)) fair_window = 0;
    fair_tolerance_pct = 5.0;
    if ($value$plusargs("fair_tolerance_pct=%s", text)) fair_tolerance_pct = text.atoreal();
    if (!$value$plusargs("rate_thread=%d", rate_thread)) rate_thread = -1;
    if (!$value$plusargs("alone_from=%d", alone_from)) alone_from = 0;
    if (!$value$plusargs("shared_from=%d", shared_from)) shared_from = 0;
    if (!$value$plusargs("rate_window=%d", rate_window)) rate_window = 0;
    rate_min_pct = 50.0;
    if ($value$plusargs("rate_min_pct=%s", text)) rate_min_pct = text.atoreal();
  end

  function automatic bit inside_window(longint from, longint window);
    return window != 0 && cycle >= from && cycle < from + window;
  endfunction

  // Count renamed micro-ops and retired instructions in the windows
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni && first_done == 0 && (done_i & active_i) != '0) first_done = cycle;
    if (rst_ni) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (inside_window(rename_from, rename_window)) renamed_total += longint'(fe_accept_i[t]);
        if (t == rate_thread && inside_window(alone_from, rate_window))
          renamed_alone += longint'(fe_accept_i[t]);
        if (t == rate_thread && inside_window(shared_from, rate_window))
          renamed_shared += longint'(fe_accept_i[t]);
      end
      for (int t = 0; t < NumThreads; t++) begin
        if (thread_done_at[t] == 0 && active_i[t] && done_i[t]) thread_done_at[t] = cycle;
      end
      for (int i = 0; i < NumRetireSlots; i++) begin
        int t;
        if (!retire_i[i].valid || retire_i[i].trap) continue;
        t = int'(retire_i[i].thread);
        if (inside_window(fair_from, fair_window)) fair_retired[t]++;
        if (thread_done_at[t] == 0) thread_retired[t]++;
        if (t == rate_thread && inside_window(alone_from, rate_window)) retired_alone++;
        if (t == rate_thread && inside_window(shared_from, rate_window)) retired_shared++;
      end
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("[%0d] MEASURE ERROR: %s", cycle, message);
  endfunction

  // A window must close before the first thread ends its program
  function automatic bit window_short(string what, longint window_end);
    if (first_done == 0 && cycle >= window_end) return 0;
    if (first_done != 0 && first_done >= window_end) return 0;
    fail($sformatf("%s window ends in cycle %0d, the first program ended in %0d", what,
                   window_end, first_done));
    return 1;
  endfunction

  // Print the figures at the end of the test and check them
  function automatic void report();
    if (rename_window != 0) begin
      real rate;
      rate = real'(renamed_total) / real'(rename_window);
      $display("MEASURE rename bandwidth: %0d micro-ops renamed in cycles %0d to %0d, %0.3f per cycle (target %0.2f)",
               renamed_total, rename_from, rename_from + rename_window, rate, rename_target);
      if (window_short("rename", rename_from + rename_window)) begin
      end else if (rate < rename_target)
        fail($sformatf("rename bandwidth %0.3f below the target %0.2f", rate, rename_target));
    end

    if (fair_window != 0) begin
      real mean;
      real worst;
      int threads;
      mean = 0.0;
      threads = 0;
      worst = 0.0;
      for (int t = 0; t < NumThreads; t++) begin
        if (!active_i[t]) continue;
        mean += real'(fair_retired[t]);
        threads++;
      end
      if (threads != 0) mean = mean / real'(threads);
      for (int t = 0; t < NumThreads; t++) begin
        real deviation;
        if (!active_i[t]) continue;
        deviation = (mean > 0.0) ? 100.0 * (real'(fair_retired[t]) - mean) / mean : 100.0;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
        $display("MEASURE fairness: thread %0d retired %0d in cycles %0d to %0d, %0.2f%% from the mean %0.1f",
                 t, fair_retired[t], fair_from, fair_from + fair_window, deviation, mean);
      end
      $display("MEASURE fairness: largest deviation %0.2f%% (target %0.1f%%)", worst,
               fair_tolerance_pct);
      if (window_short("fairness", fair_from + fair_window)) begin
      end else if (threads < 2 || worst > fair_tolerance_pct)
        fail($sformatf("retired counts differ by up to %0.2f%% from the mean", worst));
    end

    if (retire_rate) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (!active_i[t]) continue;
        if (thread_done_at[t] == 0) begin
          fail($sformatf("retire rate of thread %0d not measured: its program did not end", t));
          continue;
        end
        $display("MEASURE retire rate: thread %0d retired %0d micro-ops in %0d cycles, %0.3f per cycle",
                 t, thread_retired[t], thread_done_at[t],
                 real'(thread_retired[t]) / real'(thread_done_at[t]));
      end
    end

    if (rate_thread >= 0 && rate_window != 0) begin
      real alone;
      real shared;
      real ratio;
      alone = real'(renamed_alone) / real'(rate_window);
      shared = real'(renamed_shared) / real'(rate_window);
      ratio = (alone > 0.0) ? 100.0 * shared / alone : 0.0;
      $display("MEASURE thread %0d alone (cycles %0d to %0d): %0.3f renamed, %0.3f retired per cycle",
               rate_thread, alone_from, alone_from + rate_window, alone,
               real'(retired_alone) / real'(rate_window));
      $display("MEASURE thread %0d shared (cycles %0d to %0d): %0.3f renamed, %0.3f retired per cycle",
               rate_thread, shared_from, shared_from + rate_window, shared,
               real'(retired_shared) / real'(rate_window));
      $display("MEASURE thread %0d keeps %0.1f%% of its rename rate (check %0.1f%%)", rate_thread,
               ratio, rate_min_pct);
      if (window_short("rate", shared_from + rate_window)) begin
      end else if (ratio < rate_min_pct)
        fail($sformatf("thread %0d keeps %0.1f%% of its rename rate", rate_thread, ratio));
    end
  endfunction

endmodule
/* verilator lint_on UNUSEDSIGNAL */
