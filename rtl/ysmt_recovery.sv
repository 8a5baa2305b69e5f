// Recovery and thread control

`include "ysmt_assert.svh"

module ysmt_recovery
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Branch completion on ALU/BR and its entry
    // Only the identity, mispredict and target of the completion are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_t    cpl_branch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    cpl_branch_accept_i,
    input logic    branch_has_cp_i,
    input cp_id_t  branch_cp_id_i,
    input sq_idx_t branch_sq_idx_i,

    // Thread queues
    input seq_t [NumThreads-1:0] head_i,
    input seq_t [NumThreads-1:0] tail_i,

    // Commit selection
    input thread_t commit_thread_i,
    input logic    event_i,
    input logic    event_kill_i,
    input logic    log_pop_i,
    input logic    park_i,

    // Head event two cycles after its selection
    input logic    take_valid_i,
    input thread_t take_thread_i,
    input logic    take_refetch_i,
    input logic    take_kill_i,
    input seq_t    take_seq_i,
    input sq_idx_t take_sq_idx_i,
    input xlen_t   trace_head_pc_i,

    // Thread control and interrupts
    input  thread_ctrl_t  [NumThreads-1:0] thread_ctrl_i,
    input  logic          [NumThreads-1:0] irq_i,
    input  xlen_t         [NumThreads-1:0] trap_vector_i,
    output thread_state_e [NumThreads-1:0] thread_state_o,
    output thread_mask_t                   thread_block_o,

    // State seen by commit
    output logic  [NumThreads-1:0] limit_valid_o,
    output seq_t  [NumThreads-1:0] limit_seq_o,
    output logic  [NumThreads-1:0] irq_pending_o,
    output logic  [NumThreads-1:0] kill_pending_o,
    output xlen_t [NumThreads-1:0] log_target_o,

    // Tail truncation
    output logic    [NumThreads-1:0] trunc_valid_o,
    output seq_t    [NumThreads-1:0] trunc_seq_o,
    output sq_idx_t [NumThreads-1:0] trunc_sq_idx_o,

    // Walker read port
    output thread_t                walk_thread_o,
    output seq_t                   walk_ptr_o,
    input  reg_class_e [Width-1:0] walk_dst_class_i,
    input  areg_t      [Width-1:0] walk_dst_arch_i,
    input  preg_t      [Width-1:0] walk_dst_i,
    input  preg_t      [Width-1:0] walk_dst_old_i,

    // Broadcasts
    output flush_t      [NumThreads-1:0] flush_o,
    output redirect_t   [NumThreads-1:0] redirect_o,
    output restore_t                     restore_o,
    output cp_release_t                  cp_release_o,
    output sq_rewind_t  [NumThreads-1:0] sq_rewind_o,
    output walk_t                        walk_o
);

  localparam int unsigned LogIdxW = $clog2(RedirectLogDepth);
  localparam int unsigned LogCountW = $clog2(RedirectLogDepth + 1);

  typedef logic [LogIdxW-1:0] log_idx_t;
  typedef logic [LogCountW-1:0] log_count_t;

  // A pending boundary kills seq when seq is at or younger than it
  function automatic logic limit_kills(logic valid, seq_t boundary, seq_t seq);
    flush_t flush;
    flush.valid = valid;
    flush.all = 1'b0;
    flush.boundary = boundary;
    return seq_killed(flush, seq);
  endfunction

  // Thread a number of steps after base, wrapping at NumThreads
  function automatic thread_t thread_after(thread_t base, int unsigned step);
    int unsigned thread;
    thread = int'(base) + step;
    if (thread >= NumThreads) begin
      thread = thread - NumThreads;
    end
    return thread_t'(thread);
  endfunction

  // Registered broadcasts
  flush_t [NumThreads-1:0] flush_q;
  flush_t [NumThreads-1:0] flush_d;
  redirect_t [NumThreads-1:0] redirect_q;
  redirect_t [NumThreads-1:0] redirect_d;
  logic [NumThreads-1:0] redirect_trace_q;
  logic [NumThreads-1:0] redirect_trace_d;
  restore_t restore_q;
  restore_t restore_d;
  cp_release_t cp_release_q;
  cp_release_t cp_release_d;
  sq_rewind_t [NumThreads-1:0] sq_rewind_q;
  sq_rewind_t [NumThreads-1:0] sq_rewind_d;
  walk_t walk_q;
  walk_t walk_d;

  // Per-thread recovery state
  logic [NumThreads-1:0] limit_valid_q;
  logic [NumThreads-1:0] limit_valid_d;
  seq_t [NumThreads-1:0] limit_seq_q;
  seq_t [NumThreads-1:0] limit_seq_d;
  logic [NumThreads-1:0] event_pending_q;
  logic [NumThreads-1:0] event_pending_d;
  logic [NumThreads-1:0] irq_q;
  logic [NumThreads-1:0] kill_pending_q;
  logic [NumThreads-1:0] kill_pending_d;
  logic [NumThreads-1:0] kill_chosen_q;
  logic [NumThreads-1:0] kill_chosen_d;
  logic [NumThreads-1:0] start_pending_q;
  logic [NumThreads-1:0] start_pending_d;
  logic [NumThreads-1:0] start_park_q;
  logic [NumThreads-1:0] start_park_d;
  xlen_t [NumThreads-1:0] start_pc_q;
  xlen_t [NumThreads-1:0] start_pc_d;
  thread_state_e [NumThreads-1:0] state_q;
  thread_state_e [NumThreads-1:0] state_d;

  // Walk requests and the walker
  logic [NumThreads-1:0] walk_pending_q;
  logic [NumThreads-1:0] walk_pending_d;
  seq_t [NumThreads-1:0] walk_ptr_q;
  seq_t [NumThreads-1:0] walk_ptr_d;
  seq_t [NumThreads-1:0] walk_target_q;
  seq_t [NumThreads-1:0] walk_target_d;
  sq_idx_t [NumThreads-1:0] walk_sq_idx_q;
  sq_idx_t [NumThreads-1:0] walk_sq_idx_d;
  logic walker_active_q;
  logic walker_active_d;
  thread_t walker_thread_q;
  thread_t walker_thread_d;
  thread_t walker_rotate_q;
  thread_t walker_rotate_d;

  // Redirect logs
  log_idx_t [NumThreads-1:0] log_head_q;
  log_idx_t [NumThreads-1:0] log_head_d;
  log_count_t [NumThreads-1:0] log_count_q;
  log_count_t [NumThreads-1:0] log_count_d;
  seq_t [NumThreads-1:0][RedirectLogDepth-1:0] log_seq_q;
  seq_t [NumThreads-1:0][RedirectLogDepth-1:0] log_seq_d;
  xlen_t [NumThreads-1:0][RedirectLogDepth-1:0] log_target_q;
  xlen_t [NumThreads-1:0][RedirectLogDepth-1:0] log_target_d;

  // Take a mispredict unless a flush already taken or taken now kills the branch
  // Everything below is built as if no head event were chosen this cycle, and event_now
  // only gates the values right before the registers. The commit choice arrives late, so
  // it must stay off the walker, the log trim and the limit compare.
  thread_t branch_thread;
  seq_t branch_seq;
  logic mispredict_take;
  logic mispredict_restore;
  logic mispredict_live;
  logic restore_live;
  logic [NumThreads-1:0] full_take;
  logic [NumThreads-1:0] event_now;

  assign branch_thread = cpl_branch_i.thread;
  assign branch_seq = cpl_branch_i.seq;

  // A head event decided this cycle counts as a full flush already taken
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      full_take[thread] = take_valid_i && take_thread_i == thread_t'(thread);
      event_now[thread] = event_i && commit_thread_i == thread_t'(thread);
    end
  end

  assign mispredict_take = cpl_branch_i.valid && cpl_branch_accept_i &&
      cpl_branch_i.mispredict && !full_take[branch_thread] && !limit_kills(
      limit_valid_q[branch_thread], limit_seq_q[branch_thread], branch_seq
  );
  assign mispredict_restore = mispredict_take && branch_has_cp_i;
  assign mispredict_live = mispredict_take && !event_now[branch_thread];
  assign restore_live = mispredict_restore && !event_now[branch_thread];

  // Release the checkpoint of a branch resolved correctly
  always_comb begin
    cp_release_d.valid = cpl_branch_i.valid && cpl_branch_accept_i &&
        !cpl_branch_i.mispredict && branch_has_cp_i && !full_take[branch_thread] &&
        !limit_kills(limit_valid_q[branch_thread], limit_seq_q[branch_thread], branch_seq) &&
        !event_now[branch_thread];
    cp_release_d.cp_id = branch_cp_id_i;
  end

  // Start a stopped thread once its kills have been broadcast
  // A chosen kill is held in kill_chosen_q until its take, because a start sent earlier
  // would run the thread before the kill's flush stops it again.
  logic [NumThreads-1:0] start_ready;
  logic [NumThreads-1:0] start_go;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      start_ready[thread] = start_pending_q[thread] && state_q[thread] == ThreadStopped &&
          !kill_pending_q[thread] && !kill_chosen_q[thread] && !full_take[thread];
      start_go[thread] = start_ready[thread] &&
          !(mispredict_take && branch_thread == thread_t'(thread));
    end
  end

  // Build flushes, redirects and store rewinds
  logic [NumThreads-1:0] flush_raw;

  always_comb begin
    restore_d.valid  = restore_live;
    restore_d.thread = branch_thread;
    restore_d.cp_id  = branch_cp_id_i;
    for (int thread = 0; thread < NumThreads; thread++) begin
      flush_d[thread] = '0;
      sq_rewind_d[thread] = '0;
      redirect_d[thread] = '0;
      redirect_trace_d[thread] = 1'b0;
      if (full_take[thread]) begin
        flush_d[thread].valid = 1'b1;
        flush_d[thread].all = 1'b1;
        flush_d[thread].boundary = take_seq_i;
        sq_rewind_d[thread].valid = 1'b1;
        sq_rewind_d[thread].sq_idx = take_sq_idx_i;
        redirect_d[thread].valid = 1'b1;
        if (take_kill_i) begin
          redirect_d[thread].kind = RedirectStop;
        end else if (take_refetch_i) begin
          redirect_d[thread].kind  = RedirectRefetch;
          redirect_trace_d[thread] = 1'b1;
        end else begin
          redirect_d[thread].kind = RedirectTrap;
          redirect_d[thread].pc   = trap_vector_i[thread];
        end
      end else if (mispredict_take && branch_thread == thread_t'(thread)) begin
        flush_d[thread].valid = 1'b1;
        flush_d[thread].boundary = branch_seq + seq_t'(1);
        sq_rewind_d[thread].valid = 1'b1;
        sq_rewind_d[thread].sq_idx = branch_sq_idx_i;
        redirect_d[thread].valid = 1'b1;
        redirect_d[thread].kind = RedirectMispredict;
        redirect_d[thread].pc = cpl_branch_i.target;
      end else if (start_go[thread]) begin
        redirect_d[thread].valid = 1'b1;
        redirect_d[thread].kind = RedirectResume;
        redirect_d[thread].pc = start_pc_q[thread];
      end

      // Drop the mispredict of a thread whose head event is chosen now
      flush_raw[thread] = flush_d[thread].valid;
      if (event_now[thread] && !full_take[thread]) begin
        flush_d[thread] = '0;
        sq_rewind_d[thread] = '0;
        redirect_d[thread] = '0;
        redirect_trace_d[thread] = 1'b0;
      end
    end
  end

  // Walker: one thread at a time, four entries per step, youngest first
  // The thread is picked from registered state, and a restore decided now only stops its
  // step, so the read port address never waits for the completion checks. The step stays
  // stopped even when a head event of the same cycle drops the restore, so the walker
  // never waits for the commit choice either. The walker then serves the thread again.
  logic [NumThreads-1:0] walk_flush;
  logic [NumThreads-1:0] walk_abort;
  logic [NumThreads-1:0] walk_ready;
  logic walk_pick;
  thread_t walk_thread;
  logic walk_step;
  logic walk_done;
  seq_t walk_distance;
  count_t walk_count;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      walk_flush[thread] = flush_q[thread].valid &&
          !(restore_q.valid && restore_q.thread == thread_t'(thread));
      walk_abort[thread] = mispredict_restore && branch_thread == thread_t'(thread);
    end
    walk_ready  = walk_pending_q & ~walk_abort;

    walk_pick   = walker_active_q;
    walk_thread = walker_thread_q;
    if (!walker_active_q) begin
      for (int step = NumThreads - 1; step >= 0; step--) begin
        if (walk_pending_q[thread_after(walker_rotate_q, step)]) begin
          walk_pick   = 1'b1;
          walk_thread = thread_after(walker_rotate_q, step);
        end
      end
    end

    walk_step = walk_pick && walk_ready[walk_thread];
    walk_distance = walk_ptr_q[walk_thread] - walk_target_q[walk_thread];
    walk_count = (walk_distance > seq_t'(Width)) ? count_t'(Width) : count_t'(walk_distance);
    walk_done = walk_step && walk_distance <= seq_t'(Width) && !walk_flush[walk_thread];

    walk_d = '0;
    walk_d.valid = walk_step && walk_count != '0;
    walk_d.thread = walk_thread;
    for (int slot = 0; slot < Width; slot++) begin
      walk_d.slot[slot].valid = count_t'(slot) < walk_count && walk_dst_class_i[slot] != RegNone;
      walk_d.slot[slot].rclass = walk_dst_class_i[slot];
      walk_d.slot[slot].arch = walk_dst_arch_i[slot];
      walk_d.slot[slot].old_preg = walk_dst_old_i[slot];
      walk_d.slot[slot].new_preg = walk_dst_i[slot];
    end

    walker_active_d = walk_step && !walk_done;
    walker_thread_d = walk_thread;
    walker_rotate_d = walker_rotate_q;
    if (walk_step && !walker_active_q) begin
      walker_rotate_d = thread_after(walk_thread, 1);
    end
  end

  assign walk_thread_o = walk_thread;
  assign walk_ptr_o = walk_ptr_q[walk_thread];

  // Update walk requests and truncate tails
  logic [NumThreads-1:0] walk_pending_kept;
  logic [NumThreads-1:0] walk_pending_raw;

  always_comb begin
    walk_pending_d = walk_pending_q;
    walk_ptr_d = walk_ptr_q;
    walk_target_d = walk_target_q;
    walk_sq_idx_d = walk_sq_idx_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      trunc_valid_o[thread] = 1'b0;
      trunc_seq_o[thread] = flush_q[thread].boundary;
      trunc_sq_idx_o[thread] = sq_rewind_q[thread].sq_idx;

      if (walk_step && walk_thread == thread_t'(thread)) begin
        walk_ptr_d[thread] = walk_ptr_q[thread] - seq_t'(walk_count);
        if (walk_done) begin
          walk_pending_d[thread] = 1'b0;
          trunc_valid_o[thread] = 1'b1;
          trunc_seq_o[thread] = walk_target_q[thread];
          trunc_sq_idx_o[thread] = walk_sq_idx_q[thread];
        end
      end

      // A new flush of a walking thread is older, so it only moves the target
      if (walk_flush[thread]) begin
        walk_pending_d[thread] = 1'b1;
        walk_target_d[thread]  = flush_q[thread].boundary;
        walk_sq_idx_d[thread]  = sq_rewind_q[thread].sq_idx;
        if (!walk_pending_q[thread]) begin
          walk_ptr_d[thread] = tail_i[thread];
        end
      end

      // A restore of an older branch replaces the walk
      walk_pending_kept[thread] = walk_pending_d[thread];
      if (walk_abort[thread]) begin
        walk_pending_d[thread] = 1'b0;
      end
      walk_pending_raw[thread] = walk_pending_d[thread];
      if (event_now[thread]) begin
        walk_pending_d[thread] = walk_pending_kept[thread];
      end

      if (restore_q.valid && restore_q.thread == thread_t'(thread)) begin
        trunc_valid_o[thread] = 1'b1;
      end
    end
  end

  // Hold the commit limit at the oldest pending boundary
  always_comb begin
    event_pending_d = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      seq_t oldest;
      logic set;
      seq_t candidate;

      set = limit_valid_q[thread];
      oldest = limit_seq_q[thread];
      event_pending_d[thread] = event_now[thread];

      for (int source = 1; source < 3; source++) begin
        logic valid;
        case (source)
          1: begin
            valid = mispredict_take && branch_thread == thread_t'(thread);
            candidate = branch_seq + seq_t'(1);
          end
          default: begin
            valid = full_take[thread];
            candidate = take_seq_i;
          end
        endcase
        if (valid && (!set || candidate - head_i[thread] < oldest - head_i[thread])) begin
          oldest = candidate;
        end
        set = set || valid;
      end

      // A head event puts the limit at the head, older than any other boundary
      limit_seq_d[thread] = event_now[thread] ? head_i[thread] : oldest;
      limit_valid_d[thread] = event_pending_q[thread] || flush_raw[thread] ||
          walk_pending_raw[thread] || event_pending_d[thread];
    end
  end

  // Trim, pop and push the redirect logs
  // The trim counts from the registered head, so it does not wait for the pop. An entry
  // popped now belongs to a committing branch, which is older than any branch completing
  // now, so the trim always keeps it.
  log_count_t [NumThreads-1:0] log_kept;

  always_comb begin
    logic trimmed;
    log_idx_t idx;
    log_idx_t tail;
    logic pop;

    log_head_d = log_head_q;
    log_count_d = log_count_q;
    log_seq_d = log_seq_q;
    log_target_d = log_target_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      pop = log_pop_i && commit_thread_i == thread_t'(thread);

      // The log is in program order, so the entries a flush kills form its tail
      log_kept[thread] = '0;
      trimmed = 1'b0;
      for (int entry = 0; entry < RedirectLogDepth; entry++) begin
        idx = log_head_q[thread] + log_idx_t'(entry);
        if (!trimmed && log_count_t'(entry) < log_count_q[thread] && !limit_kills(
                1'b1, branch_seq + seq_t'(1), log_seq_q[thread][idx]
            )) begin
          log_kept[thread] = log_kept[thread] + log_count_t'(1);
        end else begin
          trimmed = 1'b1;
        end
      end
      tail = log_head_q[thread] + log_idx_t'(log_kept[thread]);

      if (pop) begin
        log_head_d[thread]  = log_head_q[thread] + log_idx_t'(1);
        log_count_d[thread] = log_count_q[thread] - log_count_t'(1);
      end

      if (full_take[thread]) begin
        log_count_d[thread] = '0;
      end else if (mispredict_live && branch_thread == thread_t'(thread)) begin
        log_seq_d[thread][tail] = branch_seq;
        log_target_d[thread][tail] = cpl_branch_i.target;
        log_count_d[thread] = log_kept[thread] + log_count_t'(!pop);
      end
    end
  end

  // Kill, start, park and wake
  // A write acts on the state the thread reaches once its queued kill and held start are
  // applied. Its park and wake then go to the held start, if there is one, and to the
  // thread itself otherwise.
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      thread_ctrl_t ctrl;
      logic kill_now;
      logic kill_taken;
      logic kill_queued;
      logic start_held;
      logic start_accept;
      thread_state_e started;
      thread_state_e base;
      thread_state_e seen;

      ctrl = thread_ctrl_i[thread];
      kill_now = event_kill_i && commit_thread_i == thread_t'(thread);
      kill_taken = full_take[thread] && take_kill_i;
      kill_queued = kill_pending_q[thread] || kill_chosen_q[thread];
      started = start_park_q[thread] ? ThreadParked : ThreadRunning;

      // Apply the kill taken, the start sent and the WFI parked this cycle
      base = state_q[thread];
      if (kill_taken) begin
        base = ThreadStopped;
      end else if (start_go[thread]) begin
        base = started;
      end
      if (base == ThreadRunning && park_i && commit_thread_i == thread_t'(thread)) begin
        base = ThreadParked;
      end

      // Find the state the write acts on
      start_held = start_pending_q[thread] && !start_go[thread];
      seen = base;
      if (start_held) begin
        seen = started;
      end else if (kill_queued) begin
        seen = ThreadStopped;
      end

      // Apply kill, start, park and wake in that order
      if (ctrl.kill) begin
        seen = ThreadStopped;
        start_held = 1'b0;
      end
      start_accept = ctrl.start && seen == ThreadStopped;
      if (start_accept) begin
        seen = ThreadRunning;
        start_held = 1'b1;
      end
      if (ctrl.park && seen == ThreadRunning) begin
        seen = ThreadParked;
      end
      if (ctrl.wake && seen == ThreadParked) begin
        seen = ThreadRunning;
      end

      kill_pending_d[thread] = ctrl.kill || (kill_pending_q[thread] && !kill_now);
      kill_chosen_d[thread] = kill_now || (kill_chosen_q[thread] && !kill_taken);

      start_pending_d[thread] = start_held;
      start_park_d[thread] = start_held && seen == ThreadParked;
      start_pc_d[thread] = start_accept ? ctrl.start_pc : start_pc_q[thread];

      // Update the thread itself and wake it on its interrupt
      // Until a queued kill is broadcast, a park or wake without a start acts on the
      // thread as it stands, so its shares follow the control bits in the meantime.
      state_d[thread] = base;
      if (!start_held && !kill_queued && !ctrl.kill) begin
        state_d[thread] = seen;
      end else if (!start_held) begin
        if (ctrl.park && base == ThreadRunning) begin
          state_d[thread] = ThreadParked;
        end
        if (ctrl.wake && state_d[thread] == ThreadParked) begin
          state_d[thread] = ThreadRunning;
        end
      end
      if (state_d[thread] == ThreadParked && irq_q[thread]) begin
        state_d[thread] = ThreadRunning;
      end
    end
  end

  // Recovery registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
      redirect_q <= '0;
      redirect_trace_q <= '0;
      restore_q <= '0;
      cp_release_q <= '0;
      sq_rewind_q <= '0;
      walk_q <= '0;
      limit_valid_q <= '0;
      limit_seq_q <= '0;
      event_pending_q <= '0;
      irq_q <= '0;
      kill_pending_q <= '0;
      kill_chosen_q <= '0;
      start_pending_q <= '0;
      start_park_q <= '0;
      start_pc_q <= '0;
      state_q <= '{default: ThreadRunning};
      walk_pending_q <= '0;
      walk_ptr_q <= '0;
      walk_target_q <= '0;
      walk_sq_idx_q <= '0;
      walker_active_q <= 1'b0;
      walker_thread_q <= '0;
      walker_rotate_q <= '0;
      log_head_q <= '0;
      log_count_q <= '0;
      log_seq_q <= '0;
      log_target_q <= '0;
    end else begin
      flush_q <= flush_d;
      redirect_q <= redirect_d;
      redirect_trace_q <= redirect_trace_d;
      restore_q <= restore_d;
      cp_release_q <= cp_release_d;
      sq_rewind_q <= sq_rewind_d;
      walk_q <= walk_d;
      limit_valid_q <= limit_valid_d;
      limit_seq_q <= limit_seq_d;
      event_pending_q <= event_pending_d;
      irq_q <= irq_i;
      kill_pending_q <= kill_pending_d;
      kill_chosen_q <= kill_chosen_d;
      start_pending_q <= start_pending_d;
      start_park_q <= start_park_d;
      start_pc_q <= start_pc_d;
      state_q <= state_d;
      walk_pending_q <= walk_pending_d;
      walk_ptr_q <= walk_ptr_d;
      walk_target_q <= walk_target_d;
      walk_sq_idx_q <= walk_sq_idx_d;
      walker_active_q <= walker_active_d;
      walker_thread_q <= walker_thread_d;
      walker_rotate_q <= walker_rotate_d;
      log_head_q <= log_head_d;
      log_count_q <= log_count_d;
      log_seq_q <= log_seq_d;
      log_target_q <= log_target_d;
    end
  end

  // Outputs
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      redirect_o[thread] = redirect_q[thread];
      if (redirect_trace_q[thread]) begin
        redirect_o[thread].pc = trace_head_pc_i;
      end
      thread_block_o[thread] = state_q[thread] != ThreadRunning || limit_valid_q[thread] ||
          flush_q[thread].valid || (walk_q.valid && walk_q.thread == thread_t'(thread)) ||
          log_count_q[thread] == log_count_t'(RedirectLogDepth) || kill_pending_q[thread];
      log_target_o[thread] = log_target_q[thread][log_head_q[thread]];
    end
  end

  assign flush_o = flush_q;
  assign restore_o = restore_q;
  assign cp_release_o = cp_release_q;
  assign sq_rewind_o = sq_rewind_q;
  assign walk_o = walk_q;
  assign thread_state_o = state_q;
  assign limit_valid_o = limit_valid_q;
  assign limit_seq_o = limit_seq_q;
  assign irq_pending_o = irq_q;
  assign kill_pending_o = kill_pending_q;

`ifndef SYNTHESIS
  logic broadcasts_idle;
  logic flush_redirect_paired;
  logic rewind_paired;
  logic retarget_older;
  logic log_room;
  logic pop_with_push;
  logic [NumThreads-1:0] walk_stalled;
  logic [NumThreads-1:0] stopped;

  assign pop_with_push = log_pop_i && mispredict_live && branch_thread == commit_thread_i;
  assign walk_stalled  = event_now & walk_pending_q & walk_abort;

  always_comb begin
    flush_redirect_paired = 1'b1;
    rewind_paired = 1'b1;
    retarget_older = 1'b1;
    log_room = 1'b1;
    broadcasts_idle = !walk_q.valid && !restore_q.valid && !cp_release_q.valid;
    for (int thread = 0; thread < NumThreads; thread++) begin
      stopped[thread] = state_q[thread] == ThreadStopped;
      if (flush_q[thread].valid !=
          (redirect_q[thread].valid && redirect_q[thread].kind != RedirectResume)) begin
        flush_redirect_paired = 1'b0;
      end
      if (flush_q[thread].valid || redirect_q[thread].valid || sq_rewind_q[thread].valid) begin
        broadcasts_idle = 1'b0;
      end
      if (flush_q[thread].valid != sq_rewind_q[thread].valid) begin
        rewind_paired = 1'b0;
      end
      if (walk_flush[thread] && walk_pending_q[thread] &&
          flush_q[thread].boundary - head_i[thread] > walk_target_q[thread] - head_i[thread]) begin
        retarget_older = 1'b0;
      end
      if (log_count_q[thread] > log_count_t'(RedirectLogDepth)) begin
        log_room = 1'b0;
      end
    end
  end
`endif

  `YSMT_ASSERT(FlushWithRedirect, flush_redirect_paired)
  `YSMT_ASSERT(FlushWithRewind, rewind_paired)
  `YSMT_ASSERT(RetargetToOlder, retarget_older)
  `YSMT_ASSERT(LogNoOverflow, log_room)
  `YSMT_ASSERT(LogPushHasRoom,
               mispredict_live |-> log_count_d[branch_thread] <= log_count_t'(RedirectLogDepth))
  `YSMT_ASSERT(LogPopNotTrimmed, pop_with_push |-> log_kept[branch_thread] != '0)
  `YSMT_ASSERT(NoStartAtHeadEvent, (event_now & start_ready) == '0)
  `YSMT_ASSERT(KillTakeWasChosen, take_valid_i && take_kill_i |-> kill_chosen_q[take_thread_i])
  `YSMT_ASSERT(StartHeldForStop,
               (start_pending_q & ~kill_pending_q & ~kill_chosen_q & ~stopped) == '0)
  `YSMT_ASSERT(NoStepOnRestore, walk_step |-> !walk_abort[walk_thread])
  `YSMT_ASSERT(StalledWalkKept, (walk_stalled & ~walk_pending_d) == '0)
  `YSMT_ASSERT(
      RestoreWithFlush,
      restore_q.valid |-> flush_q[restore_q.thread].valid && !flush_q[restore_q.thread].all)
  `YSMT_ASSERT(WalkerNotPastTarget, walk_step |-> walk_distance <= seq_t'(RobEntries))
  `YSMT_ASSERT(WalkerOnPendingThread, walker_active_q |-> walk_pending_q[walker_thread_q])
  `YSMT_ASSERT(TakeOnlyAfterEvent, take_valid_i |-> limit_valid_q[take_thread_i])
  `YSMT_ASSERT(NoFlushInReset, !rst_ni |-> broadcasts_idle, clk_i, 1'b1)

endmodule
