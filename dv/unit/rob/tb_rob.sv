// Reorder buffer and commit unit testbench

module tb_rob;
  import ysmt_pkg::*;

  localparam int unsigned WaitBound = CommitPassLimit + NumThreads - 1;
  localparam int unsigned CplBranch = int'(PortAluBr);
  localparam cause_t IrqCause = cause_t'(11);
  localparam int unsigned MissHold = 16;

  // Expected reorder buffer entry
  typedef struct {
    seq_t       seq;
    rob_idx_t   rob_idx;
    uop_class_e uop_class;
    port_e      port;
    xlen_t      pc;
    insn_t      insn;
    xlen_t      pred_npc;
    reg_class_e dst_class;
    areg_t      dst_arch;
    preg_t      dst;
    preg_t      dst_old;
    logic       branch;
    logic       serialize;
    logic       wfi;
    logic       has_cp;
    cp_id_t     cp_id;
    sq_idx_t    sq_idx;
    logic       completed;
    int         visible;
    logic       exception;
    cause_t     cause;
    logic       refetch;
    logic       mispredict;
    xlen_t      target;
    int         dispatched;
    int         evicted;
    int         killed;
    logic       ignored;
    int         scheduled;
  } entry_t;

  // Completion waiting in an execution unit
  typedef struct {
    thread_t  thread;
    seq_t     seq;
    rob_idx_t rob_idx;
    int       due;
    int       port;
    logic     exception;
    cause_t   cause;
    logic     refetch;
    logic     mispredict;
    xlen_t    target;
    logic     stale;
  } pending_t;

  // Traffic mix of a named test
  typedef struct {
    int group_pct;
    int branch_pct;
    int mispredict_pct;
    int cp_pct;
    int exception_pct;
    int refetch_pct;
    int none_pct;
    int serialize_pct;
    int max_latency;
    int irq_per_mille;
    int kill_per_mille;
    int park_per_mille;
    int stale_pct;
  } mix_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // DUT ports
  dispatch_t dispatch;
  rob_alloc_t rob_alloc;
  logic [NumThreads-1:0][RobCountW-1:0] rob_count;
  logic [RobRowW:0] rob_free_rows;
  logic [NumThreads-1:0][RobBankW-1:0] rob_tail_room;
  thread_mask_t thread_block;
  cpl_t [NumCplPorts-1:0] cpl;
  logic [NumThreads-1:0] irq;
  xlen_t [NumThreads-1:0] trap_vector;
  thread_ctrl_t [NumThreads-1:0] thread_ctrl;
  thread_state_e [NumThreads-1:0] thread_state;
  flush_t [NumThreads-1:0] flush;
  redirect_t [NumThreads-1:0] redirect;
  preg_release_t [Width-1:0] commit_release;
  walk_t walk;
  restore_t restore;
  cp_release_t cp_release;
  sq_rewind_t [NumThreads-1:0] sq_rewind;
  retire_t [NumRetireSlots-1:0] retire;
  rf_read_t [NumRetireSlots-1:0] rf_read;
  xlen_t [NumRetireSlots-1:0] rf_read_data;
  logic static_mode = 1'b0;
  logic [NumThreads-1:0] miss_throttled;
  replay_apply_t replay_apply;

  ysmt_commit_recovery u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dispatch_i      (dispatch),
      .rob_alloc_o     (rob_alloc),
      .rob_count_o     (rob_count),
      .rob_free_rows_o (rob_free_rows),
      .rob_tail_room_o (rob_tail_room),
      .thread_block_o  (thread_block),
      .cpl_i           (cpl),
      .replay_apply_i  (replay_apply),
      .mode_static_i   (static_mode),
      .miss_throttled_o(miss_throttled),
      .irq_i           (irq),
      .trap_vector_i   (trap_vector),
      .thread_ctrl_i   (thread_ctrl),
      .thread_state_o  (thread_state),
      .flush_o         (flush),
      .redirect_o      (redirect),
      .commit_release_o(commit_release),
      .walk_o          (walk),
      .restore_o       (restore),
      .cp_release_o    (cp_release),
      .sq_rewind_o     (sq_rewind),
      .retire_o        (retire),
      .rf_read_o       (rf_read),
      .rf_read_data_i  (rf_read_data)
  );
  always #5 clk = ~clk;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_n = 1'b0;

  // Results
  int debug_from = -1;
  int checks;
  int failed_checks;
  int cycle;
  string test_name;
  mix_t mix;

  task automatic check(logic ok, string what);
    checks++;
    if (!ok) begin
      failed_checks++;
      if (failed_checks <= 20) begin
        $display("[%0d] FAIL %s", cycle, what);
      end
    end
  endtask

  // Deterministic random numbers
  logic [63:0] rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic logic chance(int percent);
    return below(100) < percent;
  endfunction

  function automatic logic chance_per_mille(int per_mille);
    return below(1000) < per_mille;
  endfunction

  function automatic xlen_t rf_value(reg_class_e rclass, preg_t preg);
    return 64'h9E37_79B9_7F4A_7C15 * (64'(preg) + 64'(256 * int'(rclass)) + 1);
  endfunction

  function automatic logic older(seq_t a, seq_t b);
    seq_t distance;
    distance = a - b;
    return distance[SeqW-1];
  endfunction

  // Model state
  entry_t queue[NumThreads][$];
  entry_t to_walk[NumThreads][$];
  int walk_added[NumThreads][$];
  pending_t pending[$];
  seq_t next_seq[NumThreads];
  sq_idx_t sq_next[NumThreads];
  xlen_t next_pc[NumThreads];
  int last_commit[NumThreads];
  logic serial_wait[NumThreads];
  logic irq_raised[NumThreads];
  int irq_cycle[NumThreads];
  int irq_low_cycle[NumThreads];
  logic kill_wait[NumThreads];
  int kill_cycle[NumThreads];
  int kill_busy_until;
  logic stopped[NumThreads];
  logic start_wait[NumThreads];
  xlen_t start_pc[NumThreads];
  logic parked[NumThreads];
  int flush_cycle[NumThreads];
  int mispredict_flush_cycle[NumThreads];
  logic mp_sent;
  entry_t mp_entry;
  thread_t mp_thread;
  logic cp_active[NumCheckpoints];
  thread_t cp_thread[NumCheckpoints];
  seq_t cp_seq[NumCheckpoints];
  logic cp_resolved[NumCheckpoints];
  int cp_count[NumThreads];
  int retired_total;
  int dispatched_total;
  int flush_total;
  int walk_total;
  int mispredict_total;
  int trap_total;
  int max_wait;
  int retire_groups[NumRetireSlots+1];
  int parked_cycles[NumThreads];
  int cover_head_mispredict;
  int cover_two_flushes;
  int cover_retarget;
  int cover_restore_abort;
  int cover_kill_completed;
  int cover_walker_busy;
  int cover_overdue;
  int cover_stale;
  int cover_full;

  // Commit outputs kept for the retire check
  preg_release_t [Width-1:0] release_history[4];
  rf_read_t [NumRetireSlots-1:0] read_history[4];

  // Rename stand-in: thread chosen for R1, the R1 group being built, the R2 group
  logic chosen_valid;
  thread_t chosen_thread;
  logic r1_valid;
  thread_t r1_thread;
  disp_uop_t r1_group[Width];
  int r1_count;
  logic r2_valid;
  thread_t r2_thread;
  disp_uop_t r2_group[Width];
  int r2_count;

  function automatic int find_entry(thread_t thread, seq_t seq);
    for (int index = 0; index < queue[thread].size(); index++) begin
      if (queue[thread][index].seq == seq) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Set the traffic mix of a test
  task automatic set_mix(string name);
    mix = '{
        group_pct: 70,
        branch_pct: 12,
        mispredict_pct: 10,
        cp_pct: 60,
        exception_pct: 1,
        refetch_pct: 1,
        none_pct: 3,
        serialize_pct: 1,
        max_latency: 12,
        irq_per_mille: 1,
        kill_per_mille: 0,
        park_per_mille: 0,
        stale_pct: 10
    };
    case (name)
      "steady": begin
        mix.mispredict_pct = 2;
        mix.exception_pct = 0;
        mix.refetch_pct = 0;
        mix.irq_per_mille = 0;
        mix.max_latency = 6;
      end
      "mispredict": begin
        mix.branch_pct = 30;
        mix.mispredict_pct = 35;
        mix.cp_pct = 50;
      end
      "nocheckpoint": begin
        mix.branch_pct = 25;
        mix.mispredict_pct = 30;
        mix.cp_pct = 0;
        mix.max_latency = 20;
      end
      "exceptions": begin
        mix.exception_pct = 4;
        mix.refetch_pct   = 4;
        mix.irq_per_mille = 5;
      end
      "control": begin
        mix.irq_per_mille  = 4;
        mix.kill_per_mille = 4;
        mix.park_per_mille = 4;
        mix.serialize_pct  = 5;
      end
      "headrace": begin
        mix.branch_pct = 35;
        mix.mispredict_pct = 50;
        mix.exception_pct = 8;
        mix.refetch_pct = 6;
        mix.irq_per_mille = 10;
        mix.max_latency = 3;
      end
      "pressure": begin
        mix.group_pct = 95;
        mix.max_latency = 150;
        mix.mispredict_pct = 3;
        mix.exception_pct = 0;
        mix.irq_per_mille = 0;
      end
      default: begin
      end
    endcase
  endtask

  // Build one micro-op for thread
  function automatic disp_uop_t make_uop(thread_t thread, logic alone);
    disp_uop_t uop;
    int pick;
    uop = '0;
    uop.valid = 1'b1;
    uop.pc = next_pc[thread];
    uop.insn = rand32();
    uop.pred_npc = uop.pc + 4;
    next_pc[thread] = next_pc[thread] + 4;
    pick = int'(below(100));
    if (alone) begin
      uop.uop_class = UopBranch;
      uop.serialize = 1'b1;
      uop.wfi = chance(30);
      uop.port = PortAluBr;
    end else if (pick < mix.none_pct) begin
      uop.uop_class = UopNone;
      uop.port = PortNone;
      uop.exception = chance(30);
      uop.cause = cause_t'(below(16));
    end else if (pick < mix.none_pct + mix.branch_pct) begin
      uop.uop_class = UopBranch;
      uop.branch = 1'b1;
      uop.port = PortAluBr;
      uop.pred_npc = {rand32(), rand32()} & ~64'h3;
    end else if (pick < mix.none_pct + mix.branch_pct + 15) begin
      uop.uop_class = UopLoad;
      uop.port = PortLoad;
    end else if (pick < mix.none_pct + mix.branch_pct + 25) begin
      uop.uop_class = UopStore;
      uop.port = PortStore;
    end else if (pick < mix.none_pct + mix.branch_pct + 30) begin
      uop.uop_class = UopMul;
      uop.port = PortMdu;
    end else if (pick < mix.none_pct + mix.branch_pct + 33) begin
      uop.uop_class = UopDiv;
      uop.port = PortMdu;
    end else if (pick < mix.none_pct + mix.branch_pct + 38) begin
      uop.uop_class = UopFp;
      uop.port = PortFp;
    end else begin
      uop.uop_class = UopAlu;
      uop.port = port_e'(below(3));
    end
    if (uop.uop_class != UopStore && !uop.exception && chance(80)) begin
      uop.dst_class = (uop.uop_class == UopFp) ? RegFp : RegInt;
      uop.dst_arch = areg_t'(1 + below(31));
      uop.dst = preg_t'(rand32());
      uop.dst_old = preg_t'(rand32());
    end
    return uop;
  endfunction

  // Room for a group of thread in the reorder buffer, as rename sees it
  function automatic int rob_room(thread_t thread);
    int room;
    int rows;
    rows = int'(rob_free_rows);
    room = int'(rob_tail_room[thread]);
    if (r2_valid && r2_count > 0) begin
      if (r2_thread == thread) begin
        room = room + 4 * rows - r2_count;
      end else begin
        room = room + 4 * (rows - ((r2_count > int'(rob_tail_room[r2_thread])) ? 1 : 0));
      end
    end else begin
      room = room + 4 * rows;
    end
    return room;
  endfunction

  // Checkpoints held by thread, counting the group being built
  function automatic int cp_held(thread_t thread, int r1_slots);
    int held;
    held = cp_count[thread];
    for (int slot = 0; slot < r1_slots; slot++) held += int'(r1_group[slot].has_cp);
    return held;
  endfunction

  // Checkpoints a thread may hold: eight, and in static mode the checkpoints divided among the
  // threads, at most eight
  function automatic int cp_limit();
    int limit;
    limit = MaxCheckpointsPerThread;
    if (static_mode && NumCheckpoints / NumThreads < limit) limit = NumCheckpoints / NumThreads;
    return limit;
  endfunction

  function automatic logic thread_empty(thread_t thread);
    return queue[thread].size() == 0 && to_walk[thread].size() == 0 &&
        !(r2_valid && r2_thread == thread);
  endfunction

  // Check one retire slot against the oldest expected entry
  task automatic retire_slot(int slot, thread_t thread, logic last);
    entry_t entry;
    int select_cycle;
    int ready;
    select_cycle = cycle - 3;
    if (queue[thread].size() == 0) begin
      check(1'b0, $sformatf("retire of thread %0d with nothing expected", thread));
      return;
    end
    entry = queue[thread][0];

    // Trap slots name the head entry, which the flush of this cycle kills
    if (retire[slot].trap) begin
      trap_total++;
      check(slot == 0 && last, "trap retires alone");
      if (retire[slot].intr) begin
        check(irq_raised[thread], $sformatf("interrupt of thread %0d without request", thread));
        check(retire[slot].cause == IrqCause, "interrupt cause");
        irq_raised[thread] = 1'b0;
        irq_low_cycle[thread] = cycle;
      end else begin
        check(entry.completed && entry.exception && entry.visible <= select_cycle, $sformatf(
              "trap of thread %0d seq %0d without exception", thread, entry.seq));
        check(retire[slot].cause == entry.cause, "exception cause");
        check(!irq_raised[thread] || irq_cycle[thread] + 1 > select_cycle,
              "exception taken while an interrupt was pending");
      end
      check(retire[slot].pc == entry.pc && retire[slot].insn == entry.insn, "trap pc and insn");
      check(retire[slot].npc == trap_vector[thread], "trap npc is the trap vector");
      check(retire[slot].rd_class == RegNone && retire[slot].rd_wdata == '0, "trap writes nothing");
      return;
    end

    void'(queue[thread].pop_front());
    retired_total++;
    check(entry.completed && entry.visible <= select_cycle, $sformatf(
          "thread %0d seq %0d committed before it completed", thread, entry.seq));
    check(!entry.exception && !entry.refetch, $sformatf(
          "thread %0d seq %0d committed past a fault", thread, entry.seq));
    check(!entry.ignored, $sformatf(
          "thread %0d seq %0d branch retired without its flush", thread, entry.seq));
    check(entry.evicted < 0 || cycle <= entry.evicted + 1, $sformatf(
          "thread %0d seq %0d row reused before commit", thread, entry.seq));
    check(!irq_raised[thread] || select_cycle < irq_cycle[thread] + 1, $sformatf(
          "thread %0d committed with an interrupt pending", thread));
    check(retire[slot].pc == entry.pc && retire[slot].insn == entry.insn, $sformatf(
          "thread %0d seq %0d pc and insn", thread, entry.seq));
    check(retire[slot].npc == (entry.mispredict ? entry.target : entry.pred_npc), $sformatf(
          "thread %0d seq %0d npc", thread, entry.seq));
    check(retire[slot].store == (entry.uop_class == UopStore), "store flag");
    if (entry.dst_class != RegNone) begin
      check(
          retire[slot].rd_class == entry.dst_class && retire[slot].rd == entry.dst_arch &&
            retire[slot].rd_wdata == rf_value(
          entry.dst_class, entry.dst), $sformatf(
          "thread %0d seq %0d destination and value", thread, entry.seq));
      check(
          release_history[2][slot].valid && release_history[2][slot].preg == entry.dst_old &&
            release_history[2][slot].rclass == entry.dst_class,
          $sformatf("thread %0d seq %0d old register released", thread, entry.seq));
      check(
          read_history[1][slot].valid && read_history[1][slot].preg == entry.dst &&
            read_history[1][slot].rclass == entry.dst_class,
          "register-file read");
    end else begin
      check(retire[slot].rd_class == RegNone && !release_history[2][slot].valid,
            "no destination, no release");
    end
    if (entry.serialize) begin
      check(slot == 0 && last, "serializing micro-op retires alone");
      serial_wait[thread] = 1'b0;
      if (entry.wfi && !irq[thread]) begin
        parked[thread] = 1'b1;
      end
    end
    if (entry.mispredict) begin
      check(last, "mispredicted branch ends its group");
      mispredict_total++;
    end
    if (entry.has_cp) begin
      check(
          !cp_active[entry.cp_id] || cp_seq[entry.cp_id] != entry.seq ||
            cp_thread[entry.cp_id] != thread || cp_resolved[entry.cp_id],
          "branch retired while its checkpoint is held");
    end

    // Passed-over bound for the first entry of a group
    if (slot == 0) begin
      ready = entry.visible;
      if (entry.dispatched + 1 > ready) ready = entry.dispatched + 1;
      if (last_commit[thread] + 1 > ready) ready = last_commit[thread] + 1;
      if (irq_low_cycle[thread] + 1 > ready) ready = irq_low_cycle[thread] + 1;
      if (kill_busy_until < ready) begin
        check(select_cycle - ready <= WaitBound, $sformatf(
              "thread %0d seq %0d waited %0d cycles at the head",
              thread,
              entry.seq,
              select_cycle - ready
              ));
        if (select_cycle - ready > max_wait) max_wait = select_cycle - ready;
        if (select_cycle - ready >= CommitPassLimit) cover_overdue++;
      end
    end
    last_commit[thread] = select_cycle;
  endtask

  // Kill everything of thread at or younger than boundary
  int killed_completed;

  // Miss throttle tracking
  int miss_applied;
  int miss_holds;
  int miss_last[NumThreads];
  logic throttled_before[NumThreads];

  task automatic kill_entries(thread_t thread, seq_t boundary, logic walked);
    while (queue[thread].size() > 0 && !older(
        queue[thread][$].seq, boundary
    )) begin
      entry_t entry;
      entry = queue[thread].pop_back();
      if (entry.completed) killed_completed++;
      check(entry.evicted < 0, $sformatf(
            "thread %0d seq %0d row reused while in flight", thread, entry.seq));
      if (walked) begin
        entry.killed = cycle;
        to_walk[thread].push_back(entry);
        walk_added[thread].push_back(cycle);
      end
    end
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      if (cp_active[cp] && cp_thread[cp] == thread && !older(cp_seq[cp], boundary)) begin
        cp_active[cp] = 1'b0;
        cp_count[thread]--;
      end
    end
    for (int index = pending.size() - 1; index >= 0; index--) begin
      if (pending[index].thread == thread && !older(pending[index].seq, boundary)) begin
        if (chance(mix.stale_pct)) begin
          pending[index].due   = cycle;
          pending[index].stale = 1'b1;
          cover_stale++;
        end else begin
          pending.delete(index);
        end
      end
    end
  endtask

  // Count walk-backs that meet another walk
  task automatic note_walk(thread_t thread);
    if (to_walk[thread].size() > 0) cover_retarget++;
    for (int other = 0; other < NumThreads; other++) begin
      if (other != int'(thread) && to_walk[other].size() > 0) begin
        cover_walker_busy++;
        break;
      end
    end
  endtask

  // Check the registered outputs of this cycle
  task automatic observe();
    thread_t retire_thread;
    int retire_count;
    logic trap_seen[NumThreads];

    // Shift commit history
    for (int depth = 3; depth > 0; depth--) begin
      release_history[depth] = release_history[depth-1];
      read_history[depth] = read_history[depth-1];
    end
    release_history[0] = commit_release;
    if (rob_free_rows == '0) cover_full++;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (thread_state[thread] == ThreadParked) parked_cycles[thread]++;
    end
    read_history[0] = rf_read;

    // Retire port
    retire_count = 0;
    retire_thread = retire[0].thread;
    for (int thread = 0; thread < NumThreads; thread++) trap_seen[thread] = 1'b0;
    for (int slot = 0; slot < NumRetireSlots; slot++) begin
      if (retire[slot].valid) retire_count = slot + 1;
    end
    retire_groups[retire_count]++;
    for (int slot = 0; slot < retire_count; slot++) begin
      check(retire[slot].valid && retire[slot].thread == retire_thread,
            "retire slots packed and of one thread");
      if (retire[slot].trap) trap_seen[retire_thread] = 1'b1;
      retire_slot(slot, retire_thread, slot == retire_count - 1);
    end

    // Walk-back steps
    if (walk.valid) begin
      thread_t thread;
      int step;
      thread = walk.thread;
      walk_total++;
      step = 0;
      while (step < Width && step < walk_added[thread].size() &&
             walk_added[thread][step] <= cycle - 2) begin
        step++;
      end
      check(step > 0, $sformatf("walk of thread %0d past its target", thread));
      for (int slot = 0; slot < Width; slot++) begin
        if (slot < step) begin
          entry_t entry;
          entry = to_walk[thread][slot];
          check(walk.slot[slot].valid == (entry.dst_class != RegNone), $sformatf(
                "walk slot %0d of thread %0d seq %0d", slot, thread, entry.seq));
          if (entry.dst_class != RegNone) begin
            check(
                walk.slot[slot].rclass == entry.dst_class &&
                  walk.slot[slot].arch == entry.dst_arch &&
                  walk.slot[slot].old_preg == entry.dst_old &&
                  walk.slot[slot].new_preg == entry.dst,
                $sformatf("walk fields of thread %0d seq %0d", thread, entry.seq));
          end
        end else begin
          check(!walk.slot[slot].valid, "walk slot beyond the step is empty");
        end
      end
      for (int slot = 0; slot < step; slot++) begin
        void'(to_walk[thread].pop_front());
        void'(walk_added[thread].pop_front());
      end
    end

    // Checkpoint release of a correctly resolved branch
    if (cp_release.valid) begin
      check(cp_active[cp_release.cp_id] && cp_resolved[cp_release.cp_id], $sformatf(
            "checkpoint %0d released without a correct resolution", cp_release.cp_id));
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (flush[thread].valid && cp_thread[cp_release.cp_id] == thread_t'(thread)) begin
          check(older(cp_seq[cp_release.cp_id], flush[thread].boundary),
                "checkpoint released and killed in one cycle");
        end
      end
      if (cp_active[cp_release.cp_id]) begin
        cp_active[cp_release.cp_id] = 1'b0;
        cp_count[cp_thread[cp_release.cp_id]]--;
      end
    end

    // Flushes and redirects
    begin
      int flushes;
      flushes = 0;
      for (int thread = 0; thread < NumThreads; thread++) flushes += int'(flush[thread].valid);
      if (flushes > 1) cover_two_flushes++;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      check(
          flush[thread].valid == (redirect[thread].valid &&
                                    redirect[thread].kind != RedirectResume),
          $sformatf("flush and redirect of thread %0d together", thread));
      check(flush[thread].valid == sq_rewind[thread].valid, "store rewind with every flush");
      if (redirect[thread].valid && redirect[thread].kind == RedirectResume) begin
        check(start_wait[thread] && redirect[thread].pc == start_pc[thread], "start redirect");
        start_wait[thread] = 1'b0;
        stopped[thread] = 1'b0;
      end
      if (!flush[thread].valid) begin
        check(!trap_seen[thread], "trap reported without a flush");
        continue;
      end
      flush_total++;
      if (debug_from >= 0 && cycle >= debug_from) begin
        $display("[%0d] flush thread %0d all %0d boundary %0d restore %0d kind %0d", cycle, thread,
                 flush[thread].all, flush[thread].boundary, restore.valid, redirect[thread].kind);
      end
      flush_cycle[thread] = cycle;
      if (!flush[thread].all) begin
        // Mispredict of the previous cycle
        check(
            mp_sent && mp_thread == thread_t'(thread) &&
              flush[thread].boundary == mp_entry.seq + seq_t'(1),
            $sformatf("mispredict flush of thread %0d at %0d", thread, flush[thread].boundary));
        check(redirect[thread].kind == RedirectMispredict && redirect[thread].pc == mp_entry.target,
              "mispredict redirect");
        check(sq_rewind[thread].sq_idx == mp_entry.sq_idx, "mispredict store rewind");
        check(restore.valid == mp_entry.has_cp, "restore only with a checkpoint");
        if (queue[thread].size() > 1 && queue[thread][0].seq == mp_entry.seq &&
            queue[thread][1].completed) begin
          cover_head_mispredict++;
        end
        if (mp_entry.has_cp && to_walk[thread].size() > 0) cover_restore_abort++;
        if (mp_entry.has_cp) begin
          check(restore.thread == thread_t'(thread) && restore.cp_id == mp_entry.cp_id,
                "restore names the branch checkpoint");
          cp_active[mp_entry.cp_id] = 1'b0;
          cp_count[thread]--;
          to_walk[thread].delete();
          walk_added[thread].delete();
        end
        if (!mp_entry.has_cp) note_walk(thread_t'(thread));
        kill_entries(thread_t'(thread), flush[thread].boundary, !mp_entry.has_cp);
        mispredict_flush_cycle[thread] = cycle;
        mp_sent = 1'b0;
      end else begin
        int index;
        index = find_entry(thread_t'(thread), flush[thread].boundary);
        check(!restore.valid || restore.thread != thread_t'(thread),
              "no restore with a full flush");
        if (index >= 0) begin
          entry_t entry;
          entry = queue[thread][index];
          check(index == 0, "full flush boundary is the oldest entry in flight");
          check(sq_rewind[thread].sq_idx == entry.sq_idx, "full flush store rewind");
          case (redirect[thread].kind)
            RedirectTrap: begin
              check(trap_seen[thread] && redirect[thread].pc == trap_vector[thread],
                    "trap redirect with its retire slot");
            end
            RedirectRefetch: begin
              check(
                  entry.completed && entry.refetch && !entry.exception &&
                    redirect[thread].pc == entry.pc,
                  "refetch redirect");
            end
            RedirectStop: begin
              check(kill_wait[thread], "stop without a kill");
            end
            default: check(1'b0, "full flush redirect kind");
          endcase
        end else begin
          check(
              flush[thread].boundary == next_seq[thread] && index < 0 &&
                redirect[thread].kind == RedirectStop && kill_wait[thread],
              $sformatf("full flush of thread %0d at unknown boundary", thread));
          check(sq_rewind[thread].sq_idx == sq_next[thread], "empty flush store rewind");
        end
        // A head event decided in the completion cycle of a mispredict wins over it
        check(mispredict_flush_cycle[thread] != cycle - 2,
              $sformatf("thread %0d took a mispredict decided with a head event", thread));
        killed_completed = 0;
        if (redirect[thread].kind == RedirectStop) begin
          kill_wait[thread] = 1'b0;
          kill_busy_until = cycle;
          stopped[thread] = 1'b1;
          parked[thread] = 1'b0;
        end
        note_walk(thread_t'(thread));
        kill_entries(thread_t'(thread), flush[thread].boundary, 1'b1);
        if (redirect[thread].kind == RedirectStop && killed_completed > 0) cover_kill_completed++;
      end
      next_seq[thread] = flush[thread].boundary;
      sq_next[thread]  = sq_rewind[thread].sq_idx;
      if (r1_valid && r1_thread == thread_t'(thread)) r1_valid = 1'b0;
      if (r2_valid && r2_thread == thread_t'(thread)) r2_valid = 1'b0;
      if (chosen_valid && chosen_thread == thread_t'(thread)) chosen_valid = 1'b0;
      serial_wait[thread] = 1'b0;
    end
    check(!restore.valid || flush[restore.thread].valid, "restore with its flush");

    // A mispredict not taken leaves a killed branch
    if (mp_sent) begin
      int index;
      index = find_entry(mp_thread, mp_entry.seq);
      if (index >= 0) begin
        queue[mp_thread][index].ignored = 1'b1;
      end
      mp_sent = 1'b0;
    end

    // Thread state
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (stopped[thread] && !start_wait[thread]) begin
        check(thread_state[thread] == ThreadStopped, "killed thread stopped");
      end
      if (thread_state[thread] != ThreadRunning) begin
        check(thread_block[thread], "parked or stopped thread blocked");
      end
      if (kill_wait[thread] && cycle > kill_cycle[thread] + 1) begin
        check(thread_block[thread], "thread blocked while its kill is pending");
      end
      if (parked[thread] && thread_state[thread] == ThreadRunning) begin
        parked[thread] = 1'b0;
      end
    end
  endtask

  // Present completions for this cycle
  // Mark an uncompleted head load as missed now and then
  task automatic drive_miss();
    thread_t thread;
    replay_apply = '0;
    if (!chance(5)) return;
    thread = thread_t'(below(NumThreads));
    if (queue[thread].size() == 0) return;
    if (queue[thread][0].uop_class != UopLoad || queue[thread][0].completed) return;
    replay_apply.valid = 1'b1;
    replay_apply.thread = thread;
    replay_apply.seq = queue[thread][0].seq;
    replay_apply.rob_idx = queue[thread][0].rob_idx;
    replay_apply.status = LoadMiss;
    miss_applied++;
  endtask

  // The throttle is shown one cycle late and held MissHold cycles after the missed head
  task automatic check_miss_hold();
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (throttled_before[thread] && !miss_throttled[thread] && miss_last[thread] >= 0) begin
        miss_holds++;
        check(cycle - miss_last[thread] == MissHold + 2, $sformatf(
              "thread %0d miss throttle ended %0d cycles after its missed head, not %0d", thread,
              cycle - miss_last[thread], MissHold + 2));
      end
      throttled_before[thread] = miss_throttled[thread];
      if (u_dut.u_rob_commit.head_miss[thread]) miss_last[thread] = cycle;
    end
  endtask

  task automatic drive_completions();
    logic used[NumCplPorts];
    cpl = '0;
    mp_sent = 1'b0;
    for (int port = 0; port < NumCplPorts; port++) used[port] = 1'b0;
    for (int index = 0; index < pending.size(); index++) begin
      pending_t item;
      int entry_index;
      item = pending[index];
      if (item.due > cycle || used[item.port]) continue;
      entry_index = item.stale ? -1 : find_entry(item.thread, item.seq);
      if (entry_index >= 0) begin
        check(queue[item.thread][entry_index].rob_idx == item.rob_idx,
              "completion of a live entry");
      end
      if (item.stale && flush_cycle[item.thread] != cycle) begin
        // Killed before this cycle: the execution unit has dropped it
        pending.delete(index);
        index--;
        continue;
      end
      if (debug_from >= 0 && cycle >= debug_from) begin
        $display("[%0d] cpl port %0d thread %0d seq %0d idx %0d live %0d", cycle, item.port,
                 item.thread, item.seq, item.rob_idx, entry_index >= 0);
        $display("   row owner %0d thread %0d rowseq %0d head %0d tail %0d",
                 u_dut.u_rob.owner_valid_q[item.rob_idx[RobIdxW-1:RobBankW]],
                 u_dut.u_rob.owner_thread_q[item.rob_idx[RobIdxW-1:RobBankW]],
                 u_dut.u_rob.owner_row_seq_q[item.rob_idx[RobIdxW-1:RobBankW]],
                 u_dut.u_rob.head_q[item.thread], u_dut.u_rob.tail_q[item.thread]);
      end
      used[item.port] = 1'b1;
      cpl[item.port].valid = 1'b1;
      cpl[item.port].thread = item.thread;
      cpl[item.port].seq = item.seq;
      cpl[item.port].rob_idx = item.rob_idx;
      cpl[item.port].exception = item.exception;
      cpl[item.port].cause = item.cause;
      cpl[item.port].refetch = item.refetch;
      cpl[item.port].mispredict = item.mispredict;
      cpl[item.port].target = item.target;
      if (entry_index >= 0) begin
        queue[item.thread][entry_index].completed = 1'b1;
        queue[item.thread][entry_index].visible = cycle + 1;
        queue[item.thread][entry_index].exception = item.exception;
        queue[item.thread][entry_index].cause = item.cause;
        queue[item.thread][entry_index].refetch = item.refetch;
        queue[item.thread][entry_index].mispredict = item.mispredict;
        queue[item.thread][entry_index].target = item.target;
        if (item.port == CplBranch && queue[item.thread][entry_index].has_cp &&
            !item.mispredict) begin
          cp_resolved[queue[item.thread][entry_index].cp_id] = 1'b1;
        end
        if (item.mispredict) begin
          mp_sent   = 1'b1;
          mp_thread = item.thread;
          mp_entry  = queue[item.thread][entry_index];
        end
      end
      pending.delete(index);
      index--;
    end
  endtask

  // Schedule the completion of a dispatched entry
  task automatic schedule(thread_t thread, entry_t entry);
    pending_t item;
    item.thread = thread;
    item.seq = entry.seq;
    item.rob_idx = entry.rob_idx;
    item.due = cycle + 1 + int'(below(mix.max_latency));
    item.exception = chance(mix.exception_pct);
    item.cause = cause_t'(below(16));
    item.refetch = 1'b0;
    item.mispredict = 1'b0;
    item.target = '0;
    item.stale = 1'b0;
    case (entry.uop_class)
      UopBranch: begin
        item.port = CplBranch;
        item.mispredict = entry.branch && !item.exception && chance(mix.mispredict_pct);
        item.target = item.mispredict ? entry.pred_npc + 64'h40 : entry.pred_npc;
      end
      UopLoad: begin
        item.port = chance(20) ? int'(CplRefill) : int'(PortLoad);
        item.refetch = item.port == int'(PortLoad) && !item.exception && chance(mix.refetch_pct);
        if (item.port == int'(CplRefill)) item.due = item.due + 20;
      end
      UopStore: begin
        item.port = int'(PortStore);
        item.refetch = !item.exception && chance(mix.refetch_pct);
      end
      UopMul:  item.port = int'(PortMdu);
      UopDiv: begin
        item.port = int'(CplDiv);
        item.due  = item.due + 10;
      end
      UopFp:   item.port = int'(PortFp);
      default: item.port = int'(entry.port);
    endcase
    pending.push_back(item);
  endtask

  // Move the rename stand-in one stage and dispatch the R2 group
  task automatic drive_dispatch();
    dispatch = '0;
    if (r2_valid && r2_count > 0) begin
      dispatch.valid  = 1'b1;
      dispatch.thread = r2_thread;
      for (int slot = 0; slot < r2_count; slot++) begin
        dispatch.slot[slot] = r2_group[slot];
      end
    end
  endtask

  // Record the dispatched group once rob_alloc_o has settled
  task automatic record_dispatch();
    if (!dispatch.valid) return;
    if (debug_from >= 0 && cycle >= debug_from) begin
      $display("[%0d] dispatch thread %0d seq %0d count %0d free rows %0d room %0d %0d", cycle,
               dispatch.thread, rob_alloc.seq[0], r2_count, rob_free_rows, rob_tail_room[0],
               rob_tail_room[1]);
    end
    for (int slot = 0; slot < Width; slot++) begin
      entry_t entry;
      disp_uop_t uop;
      if (!dispatch.slot[slot].valid) continue;
      uop = dispatch.slot[slot];
      check(rob_alloc.seq[slot] == next_seq[dispatch.thread], $sformatf(
            "sequence of thread %0d", dispatch.thread));
      check(rob_alloc.rob_idx[slot][RobBankW-1:0] == rob_alloc.seq[slot][RobBankW-1:0],
            "bank is position modulo four");
      // Row reuse: the old owner must already be committed
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int index = 0; index < queue[thread].size(); index++) begin
          if (queue[thread][index].rob_idx == rob_alloc.rob_idx[slot] &&
              queue[thread][index].evicted < 0) begin
            queue[thread][index].evicted = cycle;
          end
        end
        for (int index = 0; index < to_walk[thread].size(); index++) begin
          check(to_walk[thread][index].rob_idx != rob_alloc.rob_idx[slot],
                "row reused before its walk-back");
        end
      end
      entry = '{
          seq: rob_alloc.seq[slot],
          rob_idx: rob_alloc.rob_idx[slot],
          uop_class: uop.uop_class,
          port: uop.port,
          pc: uop.pc,
          insn: uop.insn,
          pred_npc: uop.pred_npc,
          dst_class: uop.dst_class,
          dst_arch: uop.dst_arch,
          dst: uop.dst,
          dst_old: uop.dst_old,
          branch: uop.branch,
          serialize: uop.serialize || uop.wfi,
          wfi: uop.wfi,
          has_cp: uop.has_cp,
          cp_id: uop.cp_id,
          sq_idx: uop.sq_idx,
          completed: uop.port == PortNone,
          visible: cycle + 1,
          exception: uop.exception,
          cause: uop.cause,
          refetch: 1'b0,
          mispredict: 1'b0,
          target: '0,
          dispatched: cycle,
          evicted: -1,
          killed: -1,
          ignored: 1'b0,
          scheduled: 0
      };
      next_seq[dispatch.thread] = next_seq[dispatch.thread] + seq_t'(1);
      sq_next[dispatch.thread] = uop.sq_idx + sq_idx_t'(uop.uop_class == UopStore);
      queue[dispatch.thread].push_back(entry);
      dispatched_total++;
      if (uop.has_cp) begin
        check(!cp_active[uop.cp_id], "checkpoint taken twice");
        cp_count[dispatch.thread]++;
        cp_active[uop.cp_id] = 1'b1;
        cp_thread[uop.cp_id] = dispatch.thread;
        cp_seq[uop.cp_id] = entry.seq;
        cp_resolved[uop.cp_id] = 1'b0;
      end
      if (uop.port != PortNone) begin
        schedule(dispatch.thread, entry);
      end
    end
  endtask

  // Build the R1 group of the chosen thread and choose the next thread
  task automatic rename_step(logic allow);
    r1_valid = 1'b0;
    r1_count = 0;

    if (chosen_valid && allow) begin
      thread_t thread;
      int room;
      int count;
      logic alone;
      thread = chosen_thread;
      room   = rob_room(thread);
      count  = 1 + int'(below(Width));
      alone  = chance(mix.serialize_pct) && thread_empty(thread);
      if (alone) count = 1;
      if (count > room) count = room;
      if (serial_wait[thread]) count = 0;
      for (int slot = 0; slot < Width; slot++) r1_group[slot] = '0;
      for (int slot = 0; slot < count; slot++) begin
        disp_uop_t uop;
        uop = make_uop(thread, alone);
        uop.sq_idx = sq_next[thread];
        for (int earlier = 0; earlier < slot; earlier++) begin
          if (r1_group[earlier].uop_class == UopStore) uop.sq_idx = uop.sq_idx + sq_idx_t'(1);
        end
        if (uop.branch && chance(
                mix.cp_pct
            ) && cp_held(
                thread, slot
            ) < cp_limit()) begin
          for (int cp = 0; cp < NumCheckpoints; cp++) begin
            logic taken;
            taken = cp_active[cp];
            for (int earlier = 0; earlier < r2_count; earlier++) begin
              if (r2_valid && r2_group[earlier].has_cp && r2_group[earlier].cp_id == cp_id_t'(cp))
                taken = 1'b1;
            end
            for (int earlier = 0; earlier < slot; earlier++) begin
              if (r1_group[earlier].has_cp && r1_group[earlier].cp_id == cp_id_t'(cp)) taken = 1'b1;
            end
            if (!taken && !uop.has_cp) begin
              uop.has_cp = 1'b1;
              uop.cp_id  = cp_id_t'(cp);
            end
          end
        end
        r1_group[slot] = uop;
      end
      if (alone && count == 1) serial_wait[thread] = 1'b1;
      r1_valid  = count > 0;
      r1_thread = thread;
      r1_count  = count;
    end

    // The R1 group dispatches in the next cycle
    r2_valid = r1_valid;
    r2_thread = r1_thread;
    r2_group = r1_group;
    r2_count = r1_count;

    // Choose the thread for the next R1 from this cycle's block
    chosen_valid = 1'b0;
    if (allow && chance(mix.group_pct)) begin
      int start;
      start = int'(below(NumThreads));
      for (int step = 0; step < NumThreads; step++) begin
        int thread;
        thread = (start + step) % NumThreads;
        if (!chosen_valid && !thread_block[thread] && !serial_wait[thread] &&
            !stopped[thread] && !kill_wait[thread]) begin
          chosen_valid  = 1'b1;
          chosen_thread = thread_t'(thread);
        end
      end
    end
  endtask

  // Interrupts, kills, parks and starts
  task automatic drive_control(logic allow);
    thread_ctrl = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (irq_raised[thread]) begin
        irq[thread] = 1'b1;
      end else begin
        irq[thread] = 1'b0;
      end
      if (!allow) continue;
      if (!irq_raised[thread] && queue[thread].size() > 0 && !stopped[thread] &&
          !kill_wait[thread] && chance_per_mille(
              mix.irq_per_mille
          )) begin
        irq_raised[thread] = 1'b1;
        irq_cycle[thread] = cycle;
        irq[thread] = 1'b1;
      end
      if (!kill_wait[thread] && !stopped[thread] && !irq_raised[thread] && chance_per_mille(
              mix.kill_per_mille
          )) begin
        thread_ctrl[thread].kill = 1'b1;
        kill_wait[thread] = 1'b1;
        kill_cycle[thread] = cycle;
        kill_busy_until = cycle + 100000;
      end else if (stopped[thread] && !start_wait[thread] && chance(5)) begin
        thread_ctrl[thread].start = 1'b1;
        thread_ctrl[thread].start_pc = {rand32(), rand32()} & ~64'h3;
        start_wait[thread] = 1'b1;
        start_pc[thread] = thread_ctrl[thread].start_pc;
        next_pc[thread] = thread_ctrl[thread].start_pc;
      end else if (!stopped[thread] && !kill_wait[thread] && chance_per_mille(
              mix.park_per_mille
          )) begin
        thread_ctrl[thread].park = 1'b1;
      end else if (thread_state[thread] == ThreadParked && chance(10)) begin
        thread_ctrl[thread].wake = 1'b1;
      end
    end
  endtask

  // Reset the model and the DUT inputs
  task automatic reset_model();
    replay_apply = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      miss_last[thread] = -1;
      throttled_before[thread] = 1'b0;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      queue[thread].delete();
      to_walk[thread].delete();
      walk_added[thread].delete();
      next_seq[thread] = '0;
      sq_next[thread] = '0;
      next_pc[thread] = 64'h1000_0000 * (thread + 1);
      last_commit[thread] = 0;
      serial_wait[thread] = 1'b0;
      irq_raised[thread] = 1'b0;
      irq_cycle[thread] = 0;
      irq_low_cycle[thread] = 0;
      kill_wait[thread] = 1'b0;
      stopped[thread] = 1'b0;
      start_wait[thread] = 1'b0;
      parked[thread] = 1'b0;
      flush_cycle[thread] = -1;
      mispredict_flush_cycle[thread] = -10;
      cp_count[thread] = 0;
      trap_vector[thread] = 64'h8000_0000 + 64'h100 * thread;
    end
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      cp_active[cp]   = 1'b0;
      cp_resolved[cp] = 1'b0;
    end
    pending.delete();
    kill_busy_until = 0;
    chosen_valid = 1'b0;
    r1_valid = 1'b0;
    r2_valid = 1'b0;
    r1_count = 0;
    r2_count = 0;
    mp_sent = 1'b0;
    for (int depth = 0; depth < 4; depth++) begin
      release_history[depth] = '0;
      read_history[depth] = '0;
    end
    dispatch = '0;
    cpl = '0;
    irq = '0;
    thread_ctrl = '0;
    rf_read_data = '0;
  endtask

  // Hold reset for a few cycles, then present a group in the first cycle after it
  task automatic apply_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    reset_model();
    for (int count = 0; count < 3; count++) begin
      @(posedge clk);
      #1;
      cycle++;
      check(
          retire[0].valid == 1'b0 && rf_read[0].valid == 1'b0 && walk.valid == 1'b0 &&
            commit_release == '0 && !restore.valid && !cp_release.valid,
          "no valid output in reset");
      for (int thread = 0; thread < NumThreads; thread++) begin
        check(!flush[thread].valid && !redirect[thread].valid && !sq_rewind[thread].valid,
              "no flush or redirect in reset");
      end
    end
    rst_n = 1'b1;
    r2_thread = thread_t'(below(NumThreads));
    r2_count = 1 + int'(below(Width));
    for (int slot = 0; slot < Width; slot++) r2_group[slot] = '0;
    for (int slot = 0; slot < r2_count; slot++) begin
      r2_group[slot] = make_uop(r2_thread, 1'b0);
      r2_group[slot].has_cp = 1'b0;
      r2_group[slot].sq_idx = '0;
      for (int earlier = 0; earlier < slot; earlier++) begin
        if (r2_group[earlier].uop_class == UopStore) r2_group[slot].sq_idx += sq_idx_t'(1);
      end
    end
    r2_valid = 1'b1;
  endtask

  // One clock cycle of traffic
  task automatic step(logic allow);
    @(posedge clk);
    #1;
    cycle++;
    for (int slot = 0; slot < NumRetireSlots; slot++) begin
      rf_read_data[slot] = rf_read[slot].valid ?
          rf_value(rf_read[slot].rclass, rf_read[slot].preg) : 64'hDEAD_BEEF;
    end
    observe();
    check_miss_hold();
    drive_completions();
    drive_miss();
    drive_dispatch();
    drive_control(allow);
    #1;
    record_dispatch();
    rename_step(allow);
  endtask

  initial begin
    int seed;
    int cycles;
    int drain;
    int static_choice;
    if (!$value$plusargs("test=%s", test_name)) test_name = "steady";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($value$plusargs("debug_from=%d", debug_from));
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (64'(seed) << 20) ^ 64'(seed);
    set_mix(test_name);
    if ($value$plusargs("static=%d", static_choice) && static_choice != 0) begin
      static_mode = 1'b1;
      test_name = {test_name, " static"};
    end
    checks = 0;
    failed_checks = 0;
    cycle = 0;
    retired_total = 0;
    dispatched_total = 0;
    flush_total = 0;
    walk_total = 0;
    mispredict_total = 0;
    trap_total = 0;
    max_wait = 0;
    foreach (retire_groups[size]) retire_groups[size] = 0;
    foreach (parked_cycles[thread]) parked_cycles[thread] = 0;
    cover_head_mispredict = 0;
    cover_two_flushes = 0;
    cover_retarget = 0;
    cover_restore_abort = 0;
    cover_kill_completed = 0;
    cover_walker_busy = 0;
    cover_overdue = 0;
    cover_stale = 0;
    cover_full = 0;
    killed_completed = 0;
    miss_applied = 0;
    miss_holds = 0;
    reset_model();
    $display("tb_rob: test %s seed %0d, %0d threads, %0d cycles", test_name, seed, NumThreads,
             cycles);

    rst_n = 1'b0;
    apply_reset();

    for (int count = 0; count < cycles; count++) begin
      if (count == cycles / 2) begin
        $display("tb_rob: reset in mid-traffic at cycle %0d", cycle);
        apply_reset();
      end
      step(1'b1);
      if (count % 5000 == 4999) begin
        $display("tb_rob: cycle %0d, dispatched %0d, retired %0d, flushes %0d, walks %0d", cycle,
                 dispatched_total, retired_total, flush_total, walk_total);
      end
    end

    // Drain with no new traffic
    for (drain = 0; drain < 3000; drain++) begin
      step(1'b0);
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      check(queue[thread].size() == 0, $sformatf(
            "thread %0d drained, %0d entries left", thread, queue[thread].size()));
      check(to_walk[thread].size() == 0, $sformatf("thread %0d walk-back finished", thread));
      check(rob_count[thread] == '0, "reorder buffer count back to zero");
    end
    begin
      int tail_rows;
      tail_rows = 0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (next_seq[thread][RobBankW-1:0] != '0) tail_rows++;
      end
      check(int'(rob_free_rows) == RobRows - tail_rows, "every row but open tail rows free");
    end
    check(retired_total > 0, "something retired");

    // Commit must reach its full width, not only one entry per cycle
    check(retire_groups[NumRetireSlots] > 0, "a full retire group seen");

    // Missed head loads must throttle their thread
    check(miss_holds > 0, "a miss throttle hold seen");

    // Park requests must show up in the thread state
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (mix.park_per_mille > 0) begin
        check(parked_cycles[thread] > 0, $sformatf("thread %0d seen parked", thread));
      end
    end

    $display("tb_rob: dispatched %0d, retired %0d, flushes %0d, walk steps %0d", dispatched_total,
             retired_total, flush_total, walk_total);
    $display("tb_rob: mispredicts %0d, traps %0d, longest head wait %0d", mispredict_total,
             trap_total, max_wait);
    $display("tb_rob: retire groups of one to four %0d %0d %0d %0d", retire_groups[1],
             retire_groups[2], retire_groups[3], retire_groups[4]);
    $display("tb_rob: parked cycles, first and last thread %0d %0d", parked_cycles[0],
             parked_cycles[NumThreads-1]);
    $display("tb_rob: covered mispredict at head %0d, two flushes %0d, retarget %0d",
             cover_head_mispredict, cover_two_flushes, cover_retarget);
    $display("tb_rob: covered restore over walk %0d, kill of completed %0d, walker busy %0d",
             cover_restore_abort, cover_kill_completed, cover_walker_busy);
    $display("tb_rob: covered overdue head %0d, stale completion %0d, cycles with no free row %0d",
             cover_overdue, cover_stale, cover_full);
    $display("tb_rob: misses applied %0d, miss throttle holds %0d", miss_applied, miss_holds);
    $display("tb_rob: %0d checks, %0d failed", checks, failed_checks);

    // One test per run, as counted by the run script
    if (failed_checks == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
