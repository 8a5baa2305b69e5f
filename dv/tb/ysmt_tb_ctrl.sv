// Thread control and full-window checks

module ysmt_tb_ctrl
  import ysmt_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  longint                              cycle_i,
    input  count_t         [    NumThreads-1:0] fe_accept_i,
    input  redirect_t      [    NumThreads-1:0] redirect_i,
    input  issue_t         [ NumIssuePorts-1:0] issue_i,
    input  cpl_t           [   NumCplPorts-1:0] cpl_i,
    input  flush_t         [    NumThreads-1:0] flush_i,
    input  retire_t        [NumRetireSlots-1:0] retire_i,
    input  thread_status_t [    NumThreads-1:0] status_i,
    output int unsigned                         error_count_o
);

  localparam logic [3:0] CtrlKill = 4'h4;
  localparam logic [3:0] CtrlStart = 4'h8;
  localparam longint KillBroadcastDelay = 5;
  localparam longint FullWindowWait = 64;

  int unsigned errors;
  int unsigned div_latency;

  initial begin
    errors = 0;
    if (!$value$plusargs("div_latency=%d", div_latency)) div_latency = 12;
  end

  assign error_count_o = errors;

  function automatic void fail(string message);
    errors++;
    $display("[%0d] CTRL ERROR: %s", cycle_i, message);
  endfunction

  // Control write in flight
  bit order_armed;
  int order_thread;
  logic [3:0] order_value;
  longint order_access;
  xlen_t order_start_pc;
  thread_state_e order_before;
  bit order_park_hold;
  int unsigned order_stops;
  int unsigned order_resumes;
  longint order_stop_cycle;
  longint order_resume_cycle;
  bit order_first_retire;
  bit order_retired_start;
  longint order_parked_takes;

  initial begin
    order_armed = 0;
    order_park_hold = 0;
    order_resume_cycle = -1;
    order_stop_cycle = -1;
  end

  // Expect the events of one THREAD_CTRL write whose access phase was in cycle access
  // A thread that ends parked must take nothing from its resume until it is woken.
  function automatic void arm_order(int thread, logic [3:0] value, longint access, xlen_t start_pc,
                                    thread_state_e previous, bit park_hold);
    order_armed = 1;
    order_thread = thread;
    order_value = value;
    order_access = access;
    order_start_pc = start_pc;
    order_before = previous;
    order_park_hold = park_hold;
    order_stops = 0;
    order_resumes = 0;
    order_stop_cycle = -1;
    order_resume_cycle = -1;
    order_first_retire = 0;
    order_retired_start = 0;
    order_parked_takes = 0;
    $display(
        "[%0d] ctrl: THREAD_CTRL(%0d) written with %h in the access phase of cycle %0d, thread %s before",
        cycle_i, thread, value, access, previous.name());
  endfunction

  // Stop the parked check at the wake, and count what the thread took before it
  function automatic void release_park_hold();
    order_park_hold = 0;
    if (order_parked_takes != 0)
      $display(
          "[%0d] ctrl: thread %0d took micro-ops in %0d cycles while it should be parked",
          cycle_i,
          order_thread,
          order_parked_takes
      );
  endfunction

  // Check the order of the stop flush, the resume and the renames of the controlled thread
  always @(posedge clk_i) begin
    if (rst_ni && order_armed) begin
      int t;
      flush_t flush;
      redirect_t redirect;
      t = order_thread;
      flush = flush_i[t];
      redirect = redirect_i[t];

      // Stop flush of the kill
      if (flush.valid && flush.all && redirect.valid && redirect.kind == RedirectStop) begin
        order_stops++;
        $display("[%0d] ctrl: thread %0d flushed with all, boundary %0d, RedirectStop", cycle_i, t,
                 flush.boundary);
        if ((order_value & CtrlKill) == '0) fail($sformatf("thread %0d stopped without a kill", t));
        else if (order_stops > 1) fail($sformatf("thread %0d stopped %0d times", t, order_stops));
        else begin
          order_stop_cycle = cycle_i;
          if (cycle_i != order_access + KillBroadcastDelay)
            fail($sformatf(
                 "kill of thread %0d broadcast in cycle %0d, expected %0d (access phase + %0d)",
                 t,
                 cycle_i,
                 order_access + KillBroadcastDelay,
                 KillBroadcastDelay
                 ));
          if (order_resumes != 0)
            fail($sformatf(
                 "thread %0d stopped in cycle %0d after its RedirectResume in cycle %0d, the kill must come first",
                 t,
                 cycle_i,
                 order_resume_cycle
                 ));
        end
      end else if (flush.valid && order_resumes == 0 &&
                   !((order_value & CtrlKill) != '0 && order_stops == 0 &&
                     order_before == ThreadRunning)) begin
        fail($sformatf(
             "thread %0d flushed with all %0d and redirect kind %0d between the write and its resume",
             t,
             flush.all,
             redirect.kind
             ));
      end

      // Resume of the start
      if (redirect.valid && redirect.kind == RedirectResume) begin
        order_resumes++;
        $display("[%0d] ctrl: thread %0d RedirectResume to %h", cycle_i, t, redirect.pc);
        if ((order_value & CtrlStart) == '0)
          fail($sformatf("thread %0d resumed without a start", t));
        else if (order_resumes > 1)
          fail($sformatf("thread %0d resumed %0d times", t, order_resumes));
        else begin
          order_resume_cycle = cycle_i;
          if (redirect.pc != order_start_pc)
            fail($sformatf(
                 "RedirectResume of thread %0d to %h, start pc %h", t, redirect.pc, order_start_pc
                 ));
          if ((order_value & CtrlKill) != '0 && order_stops == 0)
            fail($sformatf(
                 "thread %0d resumed in cycle %0d before the stop flush of its kill", t, cycle_i));
        end
      end

      // Nothing is taken while stopped, or while parked after the resume
      if (fe_accept_i[t] != '0) begin
        if (order_resumes == 0 && (order_stops != 0 || order_before == ThreadStopped))
          fail($sformatf("thread %0d takes %0d micro-ops while stopped", t, fe_accept_i[t]));
        else if (order_resumes != 0 && order_park_hold) begin
          if (order_parked_takes == 0)
            fail($sformatf(
                 "thread %0d takes %0d micro-ops after its resume, but the write parks it",
                 t,
                 fe_accept_i[t]
                 ));
          order_parked_takes++;
        end
      end

      // The first retirement after the resume is the start pc
      for (int slot = 0; slot < NumRetireSlots; slot++) begin
        if (!retire_i[slot].valid || int'(retire_i[slot].thread) != t || order_resumes == 0 ||
            order_first_retire)
          continue;
        order_first_retire = 1;
        if (retire_i[slot].pc != order_start_pc || retire_i[slot].trap) begin
          fail($sformatf(
               "thread %0d retires pc %h trap %0d first after its resume, start pc %h",
               t,
               retire_i[slot].pc,
               retire_i[slot].trap,
               order_start_pc
               ));
        end else begin
          order_retired_start = 1;
          $display("[%0d] ctrl: thread %0d retires its start pc first after the resume", cycle_i,
                   t);
        end
      end
    end
  end

  // Full-window flush in flight
  bit window_armed;
  bit window_done;
  int window_thread;
  redirect_kind_e window_kind;
  int unsigned window_entries;
  int unsigned window_walk;
  longint window_armed_at;
  longint window_flush;
  int unsigned window_steps;
  int unsigned window_slots;
  longint window_last_step;
  bit window_slot_last;

  // Last divide of every thread, and its DIV completion delay
  logic [NumThreads-1:0] divide_valid;
  seq_t divide_seq[NumThreads];
  longint divide_cycle[NumThreads];
  logic [NumThreads-1:0] divide_completed;

  initial begin
    window_armed = 0;
    window_done = 0;
    divide_valid = '0;
    divide_completed = '0;
  end

  // Expect the full flush of a thread that holds the given number of entries
  function automatic void arm_full_window(int thread, redirect_kind_e kind, int unsigned entries);
    window_armed = 1;
    window_done = 0;
    window_thread = thread;
    window_kind = kind;
    window_entries = entries;
    window_walk = (entries + Width - 1) / Width;
    window_armed_at = cycle_i;
    window_flush = -1;
    window_steps = 0;
    window_slots = 0;
    window_last_step = -1;
    window_slot_last = 0;
    $display("[%0d] ctrl: thread %0d holds %0d entries, expecting its full flush with %s", cycle_i,
             thread, status_i[thread].rob_count, kind.name());
`ifdef YSMT_GATE_LEVEL
    fail("walk-back steps cannot be seen in a gate-level build");
`endif
  endfunction

  // Walk-back steps of the unit port, as the commit chapter gives them
  walk_t walk;
`ifndef YSMT_GATE_LEVEL
  assign walk = ysmt_tb_top.u_engine.u_commit_recovery.u_recovery.walk_o;
`else
  assign walk = '0;
`endif

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      divide_valid = '0;
    end else begin
      // Record every divide presented and time its completion
      if (issue_i[PortMdu].valid && issue_i[PortMdu].uop.uop_class == UopDiv) begin
        divide_valid[issue_i[PortMdu].uop.thread] = 1'b1;
        divide_completed[issue_i[PortMdu].uop.thread] = 1'b0;
        divide_seq[issue_i[PortMdu].uop.thread] = issue_i[PortMdu].uop.seq;
        divide_cycle[issue_i[PortMdu].uop.thread] = cycle_i;
      end
      if (cpl_i[CplDiv].valid && divide_valid[cpl_i[CplDiv].thread] &&
          cpl_i[CplDiv].seq == divide_seq[cpl_i[CplDiv].thread]) begin
        int t;
        t = int'(cpl_i[CplDiv].thread);
        divide_completed[t] = 1'b1;
        if (window_armed && t == window_thread) begin
          $display(
              "[%0d] ctrl: divide seq %0d of thread %0d completes %0d cycles after it was presented",
              cycle_i, divide_seq[t], t, cycle_i - divide_cycle[t]);
          if (cycle_i - divide_cycle[t] != longint'(div_latency))
            fail($sformatf(
                 "divide of thread %0d completes %0d cycles after it was presented, expected %0d",
                 t,
                 cycle_i - divide_cycle[t],
                 div_latency
                 ));
        end
      end

      if (window_armed && !window_done) window_check();
    end
  end

  task automatic window_check();
    int t;
    flush_t flush;
    redirect_t redirect;
    longint since;
    t = window_thread;
    flush = flush_i[t];
    redirect = redirect_i[t];

    // The full flush with the divide as boundary
    if (window_flush < 0) begin
      if (32'(status_i[t].rob_count) != window_entries)
        fail($sformatf(
             "thread %0d holds %0d entries before its flush, expected %0d",
             t,
             status_i[t].rob_count,
             window_entries
             ));
      if (flush.valid) begin
        window_flush = cycle_i;
        $display(
            "[%0d] ctrl: thread %0d flushed with all %0d, boundary %0d, redirect kind %s, rob_count %0d",
            cycle_i, t, flush.all, flush.boundary, redirect.kind.name(), status_i[t].rob_count);
        if (!flush.all || !redirect.valid || redirect.kind != window_kind)
          fail($sformatf(
               "thread %0d flushed with all %0d and redirect kind %0d, expected a full flush with %s",
               t,
               flush.all,
               redirect.kind,
               window_kind.name()
               ));
        if (!divide_valid[t] || divide_completed[t])
          fail($sformatf("thread %0d has no divide in flight at its full flush", t));
        else if (flush.boundary != divide_seq[t])
          fail($sformatf(
               "full flush of thread %0d with boundary %0d, the divide has seq %0d",
               t,
               flush.boundary,
               divide_seq[t]
               ));
        if (flush.boundary[1:0] != 2'b00)
          fail($sformatf("full flush boundary %0d is not a multiple of four", flush.boundary));
        if (window_kind == RedirectTrap &&
            !(retire_i[0].valid && int'(retire_i[0].thread) == t && retire_i[0].intr))
          fail($sformatf("no interrupt slot of thread %0d on the retire port in the flush cycle", t
               ));
      end else if (cycle_i > window_armed_at + FullWindowWait) begin
        fail($sformatf(
             "no flush of thread %0d within %0d cycles of the full window", t, FullWindowWait));
        window_done = 1;
      end
      return;
    end

    // Walk-back of the whole window: one step per cycle from F+2, the entries leave with the last
    since = cycle_i - window_flush;
    if (walk.valid && int'(walk.thread) == t) begin
      window_steps++;
      window_last_step = cycle_i;
      if (since < 2 || since > 1 + window_walk)
        fail($sformatf(
             "walk step of thread %0d in F+%0d, expected F+2 to F+%0d", t, since, 1 + window_walk));
      for (int slot = 0; slot < Width; slot++) begin
        if (!walk.slot[slot].valid) continue;
        window_slots++;
        window_slot_last = since == 1 + window_walk;
      end
    end else if (since >= 2 && since <= 1 + window_walk) begin
      fail($sformatf("no walk step of thread %0d in F+%0d", t, since));
    end
    if (fe_accept_i[t] != '0 && since <= 1 + window_walk)
      fail($sformatf("thread %0d takes micro-ops in F+%0d, during its walk-back", t, since));
    if (since <= window_walk && 32'(status_i[t].rob_count) != window_entries)
      fail($sformatf(
           "rob_count of thread %0d is %0d in F+%0d, expected %0d until F+%0d",
           t,
           status_i[t].rob_count,
           since,
           window_entries,
           window_walk
           ));
    if (since == 1 + window_walk) begin
      if (status_i[t].rob_count != '0)
        fail($sformatf(
             "rob_count of thread %0d is %0d in F+%0d, expected 0", t, status_i[t].rob_count, since
             ));
      if (window_steps != window_walk)
        fail($sformatf("%0d walk steps of thread %0d, expected %0d", window_steps, t, window_walk));
      if (window_slots != 1 || !window_slot_last)
        fail($sformatf(
             "%0d valid walk slots of thread %0d, expected the divide alone in the last step",
             window_slots,
             t
             ));
      $display(
          "[%0d] ctrl: thread %0d walked back %0d steps, last in F+%0d, rob_count %0d in F+%0d",
          cycle_i, t, window_steps, window_last_step - window_flush, status_i[t].rob_count, since);
      window_done = 1;
    end
  endtask

endmodule
