// Rename cluster directed testbench

module tb_rename;
  import ysmt_pkg::*;

  localparam int unsigned IntFirstFree = 1 + (NumArchRegs - 1) * NumThreads;
  localparam int unsigned FpFirstFree = NumArchRegs * NumThreads;
  localparam int unsigned SeqSpace = 2 ** SeqW;
  localparam int DrainLimit = 400;
  localparam int DrainSettle = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Stimulus
  logic [NumThreads-1:0] fe_valid;
  count_t [NumThreads-1:0] fe_count;
  fe_uop_t [NumThreads-1:0][Width-1:0] fe_group;
  thread_mask_t thread_block;
  logic [NumThreads-1:0][RobCountW-1:0] rob_count;
  logic [RobRowW:0] rob_free_rows;
  logic [NumThreads-1:0][RobBankW-1:0] rob_tail_room;
  rob_alloc_t rob_alloc;
  logic [NumQueues-1:0][QueueCountW-1:0] queue_free;
  logic [2:0][QueueCountW-1:0] alu_port_load;
  wakeup_t [NumWakeupBuses-1:0] wakeup;
  replay_apply_t replay_apply;
  flush_t [NumThreads-1:0] flush;
  preg_release_t [Width-1:0] commit_release;
  walk_t walk;
  restore_t restore;
  cp_release_t cp_release;
  sq_rewind_t [NumThreads-1:0] sq_rewind;
  logic [NumThreads-1:0] sq_release;
  logic [NumThreads-1:0][NumQueues-1:0][QueueCountW-1:0] queue_count;
  thread_shares_t [NumThreads-1:0] shares;
  thread_state_e [NumThreads-1:0] thread_state;

  bit mode_static;
  rename_age_t rename_age;

  // Responses
  count_t [NumThreads-1:0] fe_accept;
  dispatch_t dispatch;
  logic [NumThreads-1:0][PregW:0] int_regs;
  logic [NumThreads-1:0][PregW:0] fp_regs;

  ysmt_rename_dispatch dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fe_valid_i      (fe_valid),
      .fe_count_i      (fe_count),
      .fe_group_i      (fe_group),
      .fe_accept_o     (fe_accept),
      .thread_block_i  (thread_block),
      .rob_count_i     (rob_count),
      .rob_free_rows_i (rob_free_rows),
      .rob_tail_room_i (rob_tail_room),
      .rob_alloc_i     (rob_alloc),
      .queue_free_i    (queue_free),
      .queue_count_i   (queue_count),
      .alu_port_load_i (alu_port_load),
      .wakeup_i        (wakeup),
      .mode_static_i   (mode_static),
      .rename_age_i    (rename_age),
      .shares_i        (shares),
      .thread_state_i  (thread_state),
      .miss_throttled_i('0),
      .replay_apply_i  (replay_apply),
      .flush_i         (flush),
      .commit_release_i(commit_release),
      .walk_i          (walk),
      .restore_i       (restore),
      .cp_release_i    (cp_release),
      .sq_rewind_i     (sq_rewind),
      .sq_release_i    (sq_release),
      .dispatch_o      (dispatch),
      .int_regs_o      (int_regs),
      .fp_regs_o       (fp_regs)
  );
  always #5 clk = ~clk;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_n = 1'b0;

  // Shares that never bind, or uneven shares for the share case
  bit uneven_shares;
  int rob_minimum_all;

  always_comb begin
    queue_count = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      thread_state[thread] = ThreadRunning;
      for (int resource = 0; resource < NumResources; resource++) begin
        share_count_t pool;
        pool = resource_pool(resource_e'(resource));
        shares[thread][resource].minimum = '0;
        shares[thread][resource].cap = pool;
        if (uneven_shares) begin
          shares[thread][resource].minimum = (thread == 0) ? pool >> 3 : pool >> 5;
          shares[thread][resource].cap = (thread == 0) ? pool >> 1 : (thread == 3) ? pool >> 4 : pool >> 3;
        end
        if (resource == ResRob && rob_minimum_all != 0) begin
          shares[thread][resource].minimum = share_count_t'(rob_minimum_all);
        end
      end
    end
  end

  // Check caps and the kept minimums of the register and ROB shares
  int renamed_by[NumThreads];
  int cycles_at_cap;

  function automatic void check_shares();
    int held[3][NumThreads];
    int total[3];
    int shortfall[3];
    int pools[3];
    resource_e kinds[3];
    bit at_cap;
    kinds = '{ResIntReg, ResFpReg, ResRob};
    total = '{0, 0, 0};
    shortfall = '{0, 0, 0};
    at_cap = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      held[0][thread] = int'(int_regs[thread]);
      held[1][thread] = int'(fp_regs[thread]);
      held[2][thread] = 4 * ((rob[thread].size() + 3) / 4);
    end
    for (int kind = 0; kind < 3; kind++) begin
      pools[kind] = int'(resource_pool(kinds[kind]));
      for (int thread = 0; thread < NumThreads; thread++) begin
        int cap;
        int minimum;
        cap = int'(shares[thread][kinds[kind]].cap);
        minimum = int'(shares[thread][kinds[kind]].minimum);
        total[kind] += held[kind][thread];
        if (held[kind][thread] == cap) at_cap = 1'b1;
        if (held[kind][thread] < minimum) shortfall[kind] += minimum - held[kind][thread];
        if (held[kind][thread] > cap) begin
          report($sformatf("thread %0d above its cap of resource %0d", thread, kinds[kind]), cap,
                 held[kind][thread]);
        end
      end
      if (pools[kind] - total[kind] < shortfall[kind]) begin
        report($sformatf("free units of resource %0d below the unmet minimums", kinds[kind]),
               shortfall[kind], pools[kind] - total[kind]);
      end
    end
    cycles_at_cap += at_cap;
  endfunction

  // Reorder-buffer model entry
  typedef struct {
    int         seq;
    longint     pc;
    reg_class_e dst_class;
    int         dst_arch;
    int         dst;
    int         dst_old;
    bit         branch;
    bit         has_cp;
    int         cp_id;
    bit         store;
    bit         exception;
    bit         serialize;
    int         sq_idx;
    int         ready_cycle;
  } entry_t;

  typedef struct {
    int         cycle;
    reg_class_e rclass;
    int         tag;
    int         thread;
    int         seq;
  } wake_t;

  entry_t rob[NumThreads][$];
  fe_uop_t fe_queue[NumThreads][$];
  longint next_pc[NumThreads];
  longint expect_pc[NumThreads];
  int tail_seq[NumThreads];
  int sq_count[NumThreads];
  int sq_unreleased[NumThreads];
  int model_int_map[NumThreads][NumArchRegs];
  int model_fp_map[NumThreads][NumArchRegs];
  bit int_held[NumIntPregs];
  bit fp_held[NumFpPregs];
  bit int_ready[NumIntPregs];
  bit fp_ready[NumFpPregs];
  wake_t wakes[$];

  // Poison bits of the busy-table model and the load status pending for each bit
  poison_t int_poison[NumIntPregs];
  poison_t fp_poison[NumFpPregs];
  bit status_pending[PoisonW];
  load_status_e status_of[PoisonW];
  wake_t poisoned_wake[PoisonW];
  int poison_rate;
  fe_uop_t fe_sent[$];
  walk_slot_t walk_pending[$];
  int walk_thread;
  int blocked_until[NumThreads];

  // Knobs and counters
  int cycle;
  int test_errors;
  string test_name;
  int passed;
  thread_mask_t active;
  int branch_rate;
  int mispredict_rate;
  int quick_mispredict;
  int exception_rate;
  bit front_end_on;
  int idle_rate;
  bit alu_only;
  bit tight_queues;
  int alu_skew_from;
  bit hold_commit;
  int rows_before;
  int rows_last;
  bit [1:0] rows_opened;
  int accepted_last[NumThreads];
  int tail_groups;
  int queue_writes[2][NumQueues];
  int queue_free_seen[2][NumQueues];
  int r2_squashes;
  int renamed;
  int dispatched;
  int squashed_groups;
  int restores;
  int walks;
  int no_cp_branches;
  bit plain_uops;
  bit short_groups;
  bit exact_eligibility;

  // Stop at the first error, because the model is out of step with the design after it
  function automatic void report(string what, longint expected, longint seen);
    test_errors++;
    if (test_errors > 1) return;
    $display("  ERROR in %s, cycle %0d: %s, expected %0d, seen %0d", test_name, cycle, what, expected,
             seen);
    $display("  FAIL %s", test_name);
    $display("%0d passed, 1 failed", passed);
    $finish;
  endfunction

  // Random micro-op on a small register set, so groups repeat destinations
  function automatic fe_uop_t random_uop(int thread);
    fe_uop_t uop;
    int pick;
    uop = '0;
    uop.pc = next_pc[thread];
    next_pc[thread] += 4;
    uop.insn = $urandom;
    uop.pred_npc = uop.pc + 4;
    uop.src1_class = RegInt;
    uop.src1 = areg_t'($urandom_range(6));
    uop.src2_class = ($urandom_range(3) == 0) ? RegNone : RegInt;
    uop.src2 = areg_t'($urandom_range(6));
    uop.dst_class = RegInt;
    uop.dst = areg_t'($urandom_range(6));
    uop.uop_class = UopAlu;
    if (plain_uops) begin
      uop.uop_class  = UopNone;
      uop.src1_class = RegNone;
      uop.src2_class = RegNone;
      uop.dst_class  = RegNone;
      return uop;
    end
    pick = alu_only ? 50 : $urandom_range(99);
    if (alu_only) uop.src1 = '0;
    if (pick < branch_rate) begin
      uop.uop_class = UopBranch;
      uop.branch = 1'b1;
      uop.dst_class = ($urandom_range(3) == 0) ? RegInt : RegNone;
    end else if (pick < branch_rate + 10) begin
      uop.uop_class = UopLoad;
      uop.dst_class = ($urandom_range(1) == 0) ? RegInt : RegFp;
    end else if (pick < branch_rate + 20) begin
      uop.uop_class  = UopStore;
      uop.dst_class  = RegNone;
      uop.src2_class = ($urandom_range(1) == 0) ? RegInt : RegFp;
    end else if (pick < branch_rate + 30) begin
      uop.uop_class  = UopFp;
      uop.src1_class = RegFp;
      uop.src2_class = RegFp;
      uop.dst_class  = RegFp;
    end else if (pick < branch_rate + 35) begin
      uop.uop_class = UopMul;
    end else if (pick == 99) begin
      uop.serialize = 1'b1;
    end
    if ($urandom_range(999) < exception_rate) begin
      uop.exception = 1'b1;
      uop.cause = CauseW'($urandom_range(15));
    end
    return uop;
  endfunction

  function automatic void model_reset();
    for (int thread = 0; thread < NumThreads; thread++) begin
      rob[thread].delete();
      fe_queue[thread].delete();
      next_pc[thread] = 64'h1000_0000 * (thread + 1);
      expect_pc[thread] = next_pc[thread];
      tail_seq[thread] = 0;
      sq_count[thread] = 0;
      sq_unreleased[thread] = 0;
      blocked_until[thread] = 0;
      model_int_map[thread][0] = 0;
      for (int arch = 1; arch < NumArchRegs; arch++) begin
        model_int_map[thread][arch] = 1 + (NumArchRegs - 1) * thread + arch - 1;
      end
      for (int arch = 0; arch < NumArchRegs; arch++) begin
        model_fp_map[thread][arch] = NumArchRegs * thread + arch;
      end
    end
    int_poison = '{default: '0};
    fp_poison = '{default: '0};
    status_pending = '{default: 1'b0};
    for (int preg = 0; preg < NumIntPregs; preg++) begin
      int_held[preg]  = preg < IntFirstFree;
      int_ready[preg] = 1'b1;
    end
    for (int preg = 0; preg < NumFpPregs; preg++) begin
      fp_held[preg]  = preg < FpFirstFree;
      fp_ready[preg] = 1'b1;
    end
    wakes.delete();
    walk_pending.delete();
  endfunction

  function automatic int model_map(int thread, reg_class_e rclass, int arch);
    return (rclass == RegFp) ? model_fp_map[thread][arch] : model_int_map[thread][arch];
  endfunction

  function automatic bit model_ready(reg_class_e rclass, int preg);
    bit ready;
    ready = (rclass == RegFp) ? fp_ready[preg] : int_ready[preg];
    for (int bus = 0; bus < NumWakeupBuses; bus++) begin
      if (wakeup[bus].valid && wakeup[bus].rclass == rclass && int'(wakeup[bus].tag) == preg) begin
        ready = 1'b1;
      end
    end
    return ready;
  endfunction

  function automatic int rob_total();
    int total = 0;
    for (int thread = 0; thread < NumThreads; thread++) total += rob[thread].size();
    return total;
  endfunction

  // Thread choice reference
  int choice_pointer;
  bit choice_pending;
  int choice_expected;
  int accepted_before[NumThreads];
  bit serial_before[NumThreads];
  int choice_cycles;
  int choice_ties;
  int tie_after[NumThreads];
  int r1_decides;
  int r2_decides;
  int static_differs;
  int age[NumThreads];
  int age_limit_before;
  int aged_choices;
  int aged_differs;
  int aged_ties;
  int wait_limit[NumThreads];
  int longest_wait;
  int longest_wait_bound;

  // First eligible thread at or after the pointer, the fewest in flight first in dynamic mode
  function automatic int choose(thread_mask_t eligible, int in_flight[NumThreads], int pointer,
                                bit rotate_only);
    int winner;
    winner = -1;
    for (int offset = 0; offset < NumThreads; offset++) begin
      int thread;
      thread = (pointer + offset) % NumThreads;
      if (!eligible[thread]) continue;
      if (winner < 0 || (!rotate_only && in_flight[thread] < in_flight[winner])) winner = thread;
    end
    return winner;
  endfunction

  function automatic void choice_reset();
    choice_pointer  = 0;
    choice_pending  = 1'b0;
    choice_expected = 0;
    accepted_before = '{default: 0};
    serial_before   = '{default: 1'b0};
    age             = '{default: 0};
    wait_limit      = '{default: 0};
    age_limit_before = int'(rename_age);
  endfunction

  // ROB minimum in force, a quarter of the reorder buffer in static mode
  function automatic int rob_minimum(int thread);
    if (mode_static) return int'(share_static(ResRob).minimum);
    return int'(shares[thread][ResRob].minimum);
  endfunction

  function automatic void choice_clear_counts();
    choice_cycles = 0;
    choice_ties = 0;
    tie_after = '{default: 0};
    r1_decides = 0;
    r2_decides = 0;
    static_differs = 0;
    aged_choices = 0;
    aged_differs = 0;
    aged_ties = 0;
    longest_wait = 0;
    longest_wait_bound = 0;
  endfunction

  // Check last cycle's choice and predict this cycle's
  function automatic void check_choice();
    thread_mask_t eligible;
    thread_mask_t allowed;
    bit serial_now[NumThreads];
    int in_flight[NumThreads];
    int fewer_r1[NumThreads];
    int fewer_r2[NumThreads];
    int expected;
    int lowest;
    int tied;
    int by_count;
    bit aged[NumThreads];
    bit under[NumThreads];
    int oldest;

    // The thread chosen last cycle is the one in R1 now
    if (choice_pending) begin
      if (!dut.u_dispatch.sel_valid_q) begin
        report("thread chosen for R1, none seen", choice_expected, -1);
      end else if (int'(dut.u_dispatch.sel_thread_q) != choice_expected) begin
        report("thread chosen for R1", choice_expected, dut.u_dispatch.sel_thread_q);
      end
    end else if (dut.u_dispatch.sel_valid_q) begin
      report("thread chosen for R1 with no thread eligible", -1, dut.u_dispatch.sel_thread_q);
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (fe_accept[thread] != '0 && !(choice_pending && thread == choice_expected)) begin
        report("micro-ops taken from a thread that was not chosen", choice_expected, thread);
      end
    end

    // Eligibility must meet every condition the testbench knows of
    eligible = dut.u_dispatch.eligible;
    for (int thread = 0; thread < NumThreads; thread++) begin
      serial_now[thread] = 1'b0;
      for (int slot = 0; slot < int'(fe_accept[thread]); slot++) begin
        if ((fe_group[thread][slot].serialize || fe_group[thread][slot].wfi) &&
            !fe_group[thread][slot].exception) begin
          serial_now[thread] = 1'b1;
        end
      end
      allowed[thread] = fe_valid[thread] && !thread_block[thread] && !flush[thread].valid &&
          !serial_now[thread] && !serial_before[thread];
      foreach (rob[thread][index]) begin
        if (rob[thread][index].serialize) allowed[thread] = 1'b0;
      end
    end
    if ((eligible & ~allowed) != '0) report("eligible threads", allowed, eligible);
    else if (exact_eligibility && eligible != allowed)
      report("eligible threads", allowed, eligible);

    // Micro-ops in flight in the reorder buffer, R1 and R2
    for (int thread = 0; thread < NumThreads; thread++) begin
      in_flight[thread] = int'(rob_count[thread]) + int'(fe_accept[thread]) + accepted_before[thread];
      fewer_r1[thread] = in_flight[thread] - ((fe_accept[thread] != '0) ? 1 : 0);
      fewer_r2[thread] = in_flight[thread] - ((accepted_before[thread] != 0) ? 1 : 0);
    end
    expected = choose(eligible, in_flight, choice_pointer, mode_static);
    by_count = expected;

    // An aged eligible thread goes first, the largest age first, equal ages from the pointer
    // The limit read in the cycle before is the one in force for this choice.
    for (int thread = 0; thread < NumThreads; thread++) begin
      under[thread] = in_flight[thread] < rob_minimum(thread);
      aged[thread]  = age_limit_before != 0 && age[thread] >= age_limit_before;
    end
    oldest = -1;
    for (int offset = 0; offset < NumThreads; offset++) begin
      int thread;
      thread = (choice_pointer + offset) % NumThreads;
      if (!eligible[thread] || !aged[thread]) continue;
      if (oldest < 0 || age[thread] > age[oldest]) oldest = thread;
      else if (age[thread] == age[oldest]) aged_ties++;
    end
    if (oldest >= 0) expected = oldest;
    if (expected >= 0 && aged[expected]) begin
      aged_choices++;
      if (expected != by_count) aged_differs++;
    end

    // Ages count the passes of eligible threads under their ROB minimum
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (expected >= 0 && thread != expected && eligible[thread] && under[thread]) begin
        age[thread]++;

        // A pass with the guard off leaves the rest of the wait without a bound
        if (age_limit_before == 0) wait_limit[thread] = -1;
        else if (wait_limit[thread] >= 0 && age_limit_before > wait_limit[thread])
          wait_limit[thread] = age_limit_before;
      end else begin
        age[thread] = 0;
        wait_limit[thread] = 0;
      end

      // Passed over at most max(old, new) + NumThreads - 1 times while the guard is on
      if (wait_limit[thread] > 0 && age[thread] > wait_limit[thread] + NumThreads - 1) begin
        report($sformatf("passes of thread %0d under a limit of %0d", thread, wait_limit[thread]),
               wait_limit[thread] + NumThreads - 1, age[thread]);
      end
      if (wait_limit[thread] > 0 && age[thread] > longest_wait) begin
        longest_wait = age[thread];
        longest_wait_bound = wait_limit[thread] + NumThreads - 1;
      end
    end
    age_limit_before = int'(rename_age);

    // Cases that decided the choice
    if (expected >= 0) begin
      choice_cycles++;
      lowest = in_flight[expected];
      tied   = 0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (eligible[thread] && in_flight[thread] == lowest) tied++;
      end
      if (!mode_static && tied > 1) begin
        choice_ties++;
        if (eligible[choice_pointer] && in_flight[choice_pointer] == lowest) begin
          tie_after[(choice_pointer+NumThreads-1)%NumThreads]++;
        end
      end
      if (!mode_static && choose(eligible, fewer_r1, choice_pointer, 1'b0) != expected)
        r1_decides++;
      if (!mode_static && choose(eligible, fewer_r2, choice_pointer, 1'b0) != expected)
        r2_decides++;
      if (mode_static && choose(eligible, in_flight, choice_pointer, 1'b0) != by_count) begin
        static_differs++;
      end
    end

    // The pointer moves past every winner
    choice_pending = expected >= 0;
    if (expected >= 0) begin
      choice_expected = expected;
      choice_pointer  = (expected + 1) % NumThreads;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      accepted_before[thread] = int'(fe_accept[thread]);
      serial_before[thread]   = serial_now[thread];
    end
  endfunction

  // ALU port that holds the skewed load, a different one every 200 cycles
  function automatic int skewed_port();
    return ((cycle - alu_skew_from) / 200) % 3;
  endfunction

  // Drive the registered views of the neighbours
  function automatic void drive_neighbours();
    int total;
    total = rob_total();
    for (int thread = 0; thread < NumThreads; thread++) begin
      rob_count[thread] = RobCountW'(rob[thread].size());
      rob_tail_room[thread] = RobBankW'(-tail_seq[thread]);
    end
    rob_free_rows = (total + 4 * NumThreads >= RobEntries) ? '0 :
        (RobRowW + 1)'((RobEntries - total) / RobBanks - NumThreads);
    queue_free[QueueIq0] = QueueCountW'(Iq0Entries);
    queue_free[QueueIq1] = QueueCountW'(Iq1Entries);
    queue_free[QueueMq] = QueueCountW'(MqEntries);
    queue_free[QueueFq] = QueueCountW'(FqEntries);
    alu_port_load = '0;
    if (tight_queues) begin
      if ($urandom_range(3) == 0) queue_free[QueueIq0] = QueueCountW'($urandom_range(6));
      if ($urandom_range(3) == 0) queue_free[QueueMq] = QueueCountW'($urandom_range(6));
      for (int alu = 0; alu < 3; alu++) alu_port_load[alu] = QueueCountW'($urandom_range(8));
    end
    if (alu_skew_from >= 0) alu_port_load[skewed_port()] = QueueCountW'(Iq0Entries);
    for (int thread = 0; thread < NumThreads; thread++) begin
      fe_valid[thread] = 1'b0;
      fe_count[thread] = '0;
      fe_group[thread] = '0;
      if (front_end_on && active[thread]) begin
        while (fe_queue[thread].size() < Width) fe_queue[thread].push_back(random_uop(thread));
      end
      if (fe_queue[thread].size() != 0 && $urandom_range(99) >= idle_rate) begin
        fe_valid[thread] = 1'b1;
        fe_count[thread] = count_t'((fe_queue[thread].size() < Width) ? fe_queue[thread].size() :
                                                                       Width);
        if (short_groups) fe_count[thread] = count_t'($urandom_range(int'(fe_count[thread]), 1));
        for (int slot = 0; slot < int'(fe_count[thread]); slot++) begin
          fe_group[thread][slot] = fe_queue[thread][slot];
        end
      end
    end
  endfunction

  // Position of a micro-op in flight in the model, or -1
  function automatic int find_entry(int thread, int seq);
    foreach (rob[thread][index]) begin
      if (rob[thread][index].seq == seq) return index;
    end
    return -1;
  endfunction

  // Drive this cycle's wakeup buses
  function automatic void drive_wakeups();
    int bus;
    int applied;
    int producer;
    wakeup = '0;
    bus = 0;
    for (int index = 0; index < wakes.size() && bus < NumWakeupBuses; index++) begin
      if (wakes[index].cycle <= cycle) begin
        wakeup[bus].valid = 1'b1;
        wakeup[bus].rclass = wakes[index].rclass;
        wakeup[bus].tag = PregW'(wakes[index].tag);
        wakeup[bus].thread = ThreadW'(wakes[index].thread);
        wakeup[bus].seq = SeqW'(wakes[index].seq);
        wakes.delete(index);
        index--;
        bus++;
      end
    end

    // Apply the status of the load that woke two cycles ago, and wake a cancelled register again later
    replay_apply = '0;
    applied = (cycle + 1) % PoisonW;
    if (status_pending[applied]) begin
      wake_t again;
      status_pending[applied] = 1'b0;
      again = poisoned_wake[applied];
      replay_apply.valid = 1'b1;
      replay_apply.thread = ThreadW'(again.thread);
      replay_apply.seq = SeqW'(again.seq);
      replay_apply.status = status_of[applied];
      replay_apply.poison = poison_t'(1) << applied;
      // Only a producer still in flight wakes again, and it stays until then
      producer = find_entry(again.thread, again.seq);
      if (replay_apply.status != LoadHit && producer >= 0) begin
        again.cycle = cycle + 2 + $urandom_range(4);
        wakes.push_back(again);
        rob[again.thread][producer].ready_cycle = again.cycle + 1;
      end
    end

    // The first bus wakes as a load whose status comes two cycles later, and it retires after that
    producer = wakeup[0].valid ? find_entry(int'(wakeup[0].thread), int'(wakeup[0].seq)) : -1;
    if (poison_rate > 0 && producer >= 0 && $urandom_range(99) < poison_rate) begin
      if (rob[wakeup[0].thread][producer].ready_cycle < cycle + 3) begin
        rob[wakeup[0].thread][producer].ready_cycle = cycle + 3;
      end
      wakeup[0].poison = poison_t'(1) << (cycle % PoisonW);
      status_pending[cycle%PoisonW] = 1'b1;
      status_of[cycle%PoisonW] = load_status_e'($urandom_range(2));
      poisoned_wake[cycle%PoisonW] = '{cycle: cycle + 2, rclass: wakeup[0].rclass,
                                        tag: int'(wakeup[0].tag), thread: int'(wakeup[0].thread),
                                        seq: int'(wakeup[0].seq)};
    end
  endfunction

  // Clear or cancel the applied poison bit in the busy-table model, seen by this cycle's reads
  function automatic void apply_load_status();
    poison_t clear_bit;
    poison_t cancel_bit;
    clear_bit  = replay_apply.valid ? replay_apply.poison : '0;
    cancel_bit = replay_apply.status != LoadHit ? clear_bit : '0;
    for (int preg = 0; preg < NumIntPregs; preg++) begin
      if ((int_poison[preg] & cancel_bit) != '0) begin
        int_ready[preg]  = 1'b0;
        int_poison[preg] = '0;
      end
      int_poison[preg] &= ~clear_bit;
    end
    for (int preg = 0; preg < NumFpPregs; preg++) begin
      if ((fp_poison[preg] & cancel_bit) != '0) begin
        fp_ready[preg]  = 1'b0;
        fp_poison[preg] = '0;
      end
      fp_poison[preg] &= ~clear_bit;
    end
  endfunction

  // Check the group dispatched this cycle against the model and record it
  function automatic void check_dispatch();
    int thread;
    int sq_idx;
    if (!dispatch.valid) return;
    thread = dispatch.thread;
    sq_idx = sq_count[thread];
    dispatched++;

    // Nothing of a thread is taken while its serializing micro-op is in flight
    foreach (rob[thread][index]) begin
      if (rob[thread][index].serialize) begin
        report("micro-op taken behind a serializing micro-op", 0, rob[thread][index].seq);
      end
    end
    for (int slot = 0; slot < Width; slot++) begin
      disp_uop_t uop;
      entry_t entry;
      reg_class_e sources[2];
      int source_preg[2];
      bit source_ready[2];
      uop = dispatch.slot[slot];
      if (!uop.valid) continue;
      if (uop.pc != expect_pc[thread]) report("dispatched pc", expect_pc[thread], uop.pc);
      expect_pc[thread] = uop.pc + 4;
      if (int'(uop.sq_idx) != sq_idx % (2 * SqEntries)) report("store index", sq_idx, uop.sq_idx);

      // Sources produced inside the group are never ready
      sources[0] = uop.src1_class;
      sources[1] = uop.src2_class;
      source_preg[0] = uop.src1;
      source_preg[1] = uop.src2;
      source_ready[0] = uop.src1_ready;
      source_ready[1] = uop.src2_ready;
      for (int source = 0; source < 2; source++) begin
        bit local_source;
        bit expected;
        if (sources[source] == RegNone) continue;
        local_source = 1'b0;
        for (int older = 0; older < slot; older++) begin
          if (dispatch.slot[older].dst_class == sources[source] &&
              dispatch.slot[older].dst == source_preg[source]) begin
            local_source = 1'b1;
          end
        end
        expected = !local_source && model_ready(sources[source], source_preg[source]);
        if (source_ready[source] != expected) begin
          report($sformatf("slot %0d source %0d ready", slot, source), expected,
                 source_ready[source]);
        end
      end

      // Destination takes a register nobody holds
      entry.seq = (tail_seq[thread] + slot) % SeqSpace;
      entry.pc = uop.pc;
      entry.dst_class = uop.dst_class;
      entry.dst_arch = uop.dst_arch;
      entry.dst = uop.dst;
      entry.dst_old = 0;
      entry.branch = uop.branch;
      entry.has_cp = uop.has_cp;
      entry.cp_id = uop.cp_id;
      entry.store = uop.uop_class == UopStore && !uop.exception;
      entry.exception = uop.exception;
      entry.serialize = (uop.serialize || uop.wfi) && !uop.exception;
      entry.sq_idx = sq_idx;
      entry.ready_cycle = cycle + 2 + $urandom_range(6);
      if (uop.branch && !uop.exception && !uop.has_cp) no_cp_branches++;
      if (uop.dst_class != RegNone) begin
        if (uop.dst_class == RegInt && uop.dst_arch == '0) report("x0 renamed", 0, slot);
        if (uop.dst_class == RegInt ? int_held[uop.dst] : fp_held[uop.dst]) begin
          report("destination register already held", 0, uop.dst);
        end
        entry.dst_old = model_map(thread, uop.dst_class, uop.dst_arch);
        if (int'(uop.dst_old) != entry.dst_old)
          report("old destination", entry.dst_old, uop.dst_old);
        if (uop.dst_class == RegInt) begin
          int_held[uop.dst] = 1'b1;
          model_int_map[thread][uop.dst_arch] = uop.dst;
        end else begin
          fp_held[uop.dst] = 1'b1;
          model_fp_map[thread][uop.dst_arch] = uop.dst;
        end
        wakes.push_back('{cycle: entry.ready_cycle - 1, rclass: uop.dst_class, tag: uop.dst,
                        thread: thread, seq: entry.seq});
      end
      if (entry.store) sq_idx++;
      rob[thread].push_back(entry);
    end
  endfunction

  // Check the sources' expected mapping before the group updates the model
  function automatic void check_sources();
    int thread;
    int int_map[NumArchRegs];
    int fp_map [NumArchRegs];
    if (!dispatch.valid) return;
    thread = dispatch.thread;
    for (int arch = 0; arch < NumArchRegs; arch++) begin
      int_map[arch] = model_int_map[thread][arch];
      fp_map[arch]  = model_fp_map[thread][arch];
    end
    for (int slot = 0; slot < Width; slot++) begin
      disp_uop_t uop;
      fe_uop_t   source;
      uop = dispatch.slot[slot];
      if (!uop.valid) continue;
      source = '0;
      foreach (fe_sent[index]) begin
        if (fe_sent[index].pc == uop.pc) source = fe_sent[index];
      end
      if (source.pc != uop.pc) begin
        report("dispatched micro-op was never accepted", 0, uop.pc);
        continue;
      end
      if (source.src1_class != RegNone && !(source.exception)) begin
        int expected = (source.src1_class == RegFp) ? fp_map[source.src1] : int_map[source.src1];
        if (int'(uop.src1) != expected)
          report($sformatf("slot %0d source 1", slot), expected, uop.src1);
      end
      if (source.src2_class != RegNone && !(source.exception)) begin
        int expected = (source.src2_class == RegFp) ? fp_map[source.src2] : int_map[source.src2];
        if (int'(uop.src2) != expected)
          report($sformatf("slot %0d source 2", slot), expected, uop.src2);
      end
      if (uop.dst_class == RegInt) int_map[uop.dst_arch] = uop.dst;
      if (uop.dst_class == RegFp) fp_map[uop.dst_arch] = uop.dst;
    end
  endfunction

  // Kill everything of a thread younger than an entry, youngest first
  function automatic void kill_younger(int thread, int keep, bit use_walk);
    while (rob[thread].size() > keep) begin
      entry_t entry;
      entry = rob[thread].pop_back();
      if (entry.dst_class != RegNone) begin
        if (entry.dst_class == RegInt) begin
          int_held[entry.dst] = 1'b0;
          model_int_map[thread][entry.dst_arch] = entry.dst_old;
        end else begin
          fp_held[entry.dst] = 1'b0;
          model_fp_map[thread][entry.dst_arch] = entry.dst_old;
        end
        if (use_walk) begin
          walk_pending.push_back('{valid: 1'b1, rclass: entry.dst_class,
                                 arch: areg_t'(entry.dst_arch), old_preg: PregW'(entry.dst_old),
                                 new_preg: PregW'(entry.dst)});
        end
      end
      if (entry.store) sq_count[thread]--;
    end
    for (int index = 0; index < wakes.size(); index++) begin
      if (wakes[index].thread == thread) begin
        bit live = 1'b0;
        foreach (rob[thread][entry]) begin
          if (rob[thread][entry].seq == wakes[index].seq) live = 1'b1;
        end
        if (!live) begin
          wakes.delete(index);
          index--;
        end
      end
    end
    fe_queue[thread].delete();
    next_pc[thread] += 64'h10_0000;
    expect_pc[thread] = next_pc[thread];
  endfunction

  // Take a mispredict or an exception flush on one thread
  function automatic void take_flush();
    int thread;
    int choices[$];
    if (hold_commit) return;
    if (walk_pending.size() != 0) return;
    for (int index = 0; index < NumThreads; index++) begin
      if (blocked_until[index] < cycle && rob[index].size() != 0) choices.push_back(index);
    end
    if (choices.size() == 0) return;
    thread = choices[$urandom_range(choices.size()-1)];

    // An exception at the head flushes the whole thread
    if (rob[thread][0].exception) begin
      flush[thread].valid = 1'b1;
      flush[thread].all = 1'b1;
      flush[thread].boundary = SeqW'(rob[thread][0].seq);
      sq_rewind[thread].valid = 1'b1;
      sq_rewind[thread].sq_idx = SqIdxW'(rob[thread][0].sq_idx);
      tail_seq[thread] = rob[thread][0].seq;
      kill_younger(thread, 0, 1'b1);
      walks++;
      walk_thread = thread;
      blocked_until[thread] = cycle + (walk_pending.size() + Width - 1) / Width;
      thread_block[thread] = 1'b1;
      return;
    end

    // Pick an in-flight branch, early ones most of the time
    for (int index = rob[thread].size() - 1; index >= 0; index--) begin
      if (rob[thread][index].branch && !rob[thread][index].exception && ($urandom_range(
              99
          ) < mispredict_rate ||
              (quick_mispredict != 0 && index == rob[thread].size() - 1 && $urandom_range(
              99
          ) < quick_mispredict))) begin
        entry_t branch;
        branch = rob[thread][index];
        flush[thread].valid = 1'b1;
        flush[thread].all = 1'b0;
        flush[thread].boundary = SeqW'((branch.seq + 1) % SeqSpace);
        sq_rewind[thread].valid = 1'b1;
        sq_rewind[thread].sq_idx = SqIdxW'(branch.sq_idx % (2 * SqEntries));
        kill_younger(thread, index + 1, !branch.has_cp);
        tail_seq[thread] = (branch.seq + 1) % SeqSpace;
        thread_block[thread] = 1'b1;
        if (branch.has_cp) begin
          restore.valid = 1'b1;
          restore.thread = ThreadW'(thread);
          restore.cp_id = CpIdW'(branch.cp_id);
          rob[thread][index].has_cp = 1'b0;
          blocked_until[thread] = cycle;
          restores++;
        end else begin
          walks++;
          walk_thread = thread;
          blocked_until[thread] = cycle + (walk_pending.size() + Width - 1) / Width;
        end
        return;
      end
    end
  endfunction

  // Commit completed entries of one thread from its head
  function automatic void take_commit();
    int thread;
    int choices[$];
    int slot;
    if (hold_commit) return;
    for (int index = 0; index < NumThreads; index++) begin
      if (!flush[index].valid && blocked_until[index] < cycle && rob[index].size() != 0) begin
        choices.push_back(index);
      end
    end
    if (choices.size() == 0) return;
    thread = choices[$urandom_range(choices.size()-1)];
    slot   = 0;
    while (slot < Width && rob[thread].size() != 0 && rob[thread][0].ready_cycle <= cycle &&
           !rob[thread][0].exception) begin
      entry_t entry;
      entry = rob[thread].pop_front();
      if (entry.dst_class != RegNone) begin
        commit_release[slot].valid  = 1'b1;
        commit_release[slot].rclass = entry.dst_class;
        commit_release[slot].preg   = PregW'(entry.dst_old);
        if (entry.dst_class == RegInt) int_held[entry.dst_old] = 1'b0;
        else fp_held[entry.dst_old] = 1'b0;
      end
      if (entry.store) sq_unreleased[thread]++;
      slot++;
      if (entry.has_cp) begin
        cp_release.valid = 1'b1;
        cp_release.cp_id = CpIdW'(entry.cp_id);
        break;
      end
    end
  endfunction

  // Step one walk-back slot group, youngest first
  function automatic void take_walk();
    if (walk_pending.size() == 0) return;
    walk.valid  = 1'b1;
    walk.thread = ThreadW'(walk_thread);
    for (int slot = 0; slot < Width && walk_pending.size() != 0; slot++) begin
      walk.slot[slot] = walk_pending.pop_front();
    end
    thread_block[walk_thread] = 1'b1;
  endfunction

  // One cycle of the environment
  task automatic step();
    @(negedge clk);
    flush = '0;
    restore = '0;
    walk = '0;
    cp_release = '0;
    commit_release = '0;
    sq_rewind = '0;
    sq_release = '0;
    thread_block = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (blocked_until[thread] >= cycle) thread_block[thread] = 1'b1;
      if (sq_unreleased[thread] != 0 && $urandom_range(1) == 0) begin
        sq_release[thread] = 1'b1;
        sq_unreleased[thread]--;
      end
    end
    drive_wakeups();
    take_walk();
    if ($urandom_range(99) < 30) take_flush();
    take_commit();
    for (int slot = 0; slot < Width; slot++) begin
      rob_alloc.seq[slot] = SeqW'((tail_seq[dispatch.thread] + slot) % SeqSpace);
      rob_alloc.rob_idx[slot] = '0;
    end
    #1;

    // Sample the engine's answers to this cycle's inputs
    if (dispatch.valid && flush[dispatch.thread].valid) report("dispatch in its flush cycle", 0, 1);
    if (dut.u_rename.r2_valid_q && flush[dut.u_rename.r2_thread_q].valid) r2_squashes++;
    apply_load_status();
    check_sources();
    check_dispatch();
    check_choice();

    rows_last = rows_before;
    rows_before = int'(rob_free_rows);

    // The skewed port holds a full queue more than the other ALU ports, so it comes last
    if (dispatch.valid && alu_skew_from >= 0 && (cycle - alu_skew_from) % 200 > 4) begin
      for (int slot = 0; slot < Width; slot++) begin
        if (dispatch.slot[slot].valid && dispatch.slot[slot].uop_class == UopAlu &&
            !dispatch.slot[slot].exception && !dispatch.slot[slot].serialize &&
            !dispatch.slot[slot].wfi) begin
          if (dispatch.slot[slot].port == port_e'(skewed_port())) begin
            report("first ALU micro-op bound to the most loaded ALU port", 0, slot);
          end
          break;
        end
      end
    end
    if (dispatch.valid) begin
      int count = 0;
      for (int slot = 0; slot < Width; slot++) count += dispatch.slot[slot].valid;
      renamed += count;
      renamed_by[dispatch.thread] += count;
      tail_seq[dispatch.thread] = (tail_seq[dispatch.thread] + count) % SeqSpace;
      for (int slot = 0; slot < Width; slot++) begin
        if (dispatch.slot[slot].valid && dispatch.slot[slot].uop_class == UopStore &&
            !dispatch.slot[slot].exception) begin
          sq_count[dispatch.thread]++;
        end
      end
    end
    check_rows_opened();
    check_queue_writes();
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (fe_accept[thread] > fe_count[thread])
        report("accept above count", fe_count[thread], fe_accept[thread]);
      if (flush[thread].valid && fe_accept[thread] != '0)
        report("accept in flush cycle", 0, fe_accept[thread]);
      for (int slot = 0; slot < int'(fe_accept[thread]); slot++) begin
        fe_sent.push_back(fe_queue[thread].pop_front());
      end
    end
    while (fe_sent.size() > 64) void'(fe_sent.pop_front());

    // Registers woken this cycle are ready from the next one
    for (int bus = 0; bus < NumWakeupBuses; bus++) begin
      if (wakeup[bus].valid) begin
        poison_t poison;
        poison = wakeup[bus].poison & ~(replay_apply.valid ? replay_apply.poison : '0);
        if (wakeup[bus].rclass == RegInt) begin
          int_ready[wakeup[bus].tag]  = 1'b1;
          int_poison[wakeup[bus].tag] = poison;
        end else begin
          fp_ready[wakeup[bus].tag]  = 1'b1;
          fp_poison[wakeup[bus].tag] = poison;
        end
      end
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (dispatch.slot[slot].valid && dispatch.slot[slot].dst_class == RegInt) begin
        int_ready[dispatch.slot[slot].dst]  = 1'b0;
        int_poison[dispatch.slot[slot].dst] = '0;
      end
      if (dispatch.slot[slot].valid && dispatch.slot[slot].dst_class == RegFp) begin
        fp_ready[dispatch.slot[slot].dst]  = 1'b0;
        fp_poison[dispatch.slot[slot].dst] = '0;
      end
    end

    @(posedge clk);
    #1;
    cycle++;
    check_maps();
    if (uneven_shares && rst_n) check_shares();
    drive_neighbours();
  endtask

  // Run the environment for a number of cycles. Only the process below calls step(), because
  // the simulator model holds a copy of a task for every call site.
  int steps_left = 0;

  task automatic run(int cycles);
    steps_left = cycles;
    wait (steps_left == 0);
  endtask

  initial begin
    forever begin
      wait (steps_left > 0);
      step();
      steps_left--;
    end
  end

  // Entries left in a thread's tail row
  function automatic int tail_room_model(int thread);
    return (RobBanks - tail_seq[thread] % RobBanks) % RobBanks;
  endfunction

  // A group taken in R1 opens a reorder buffer row only when the free rows of the previous
  // cycle still hold one after the rows opened by the two groups taken before it
  function automatic void check_rows_opened();
    bit opened;
    opened = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (fe_accept[thread] != '0 && int'(fe_accept[thread]) > tail_room_model(thread)) begin
        opened = 1'b1;
      end

      // Count back-to-back groups of a thread while at most one free row is left for them
      if (fe_accept[thread] != '0 && accepted_last[thread] != 0 && rows_last >= 0 &&
          rows_last - int'(rows_opened[0]) - int'(rows_opened[1]) <= 1) begin
        tail_groups++;
      end
      accepted_last[thread] = int'(fe_accept[thread]);
    end

    if (opened && rows_last >= 0 && int'(rows_opened[0]) + int'(rows_opened[1]) + 1 > rows_last) begin
      report("reorder buffer rows opened past the free rows", rows_last,
             int'(rows_opened[0]) + int'(rows_opened[1]) + 1);
    end
    rows_opened = {rows_opened[0], opened};
  endfunction

  // Queue of each issue port, from the queue table of the schedule chapter
  function automatic int port_queue_model(port_e port);
    case (port)
      PortAlu0, PortAluBr: return int'(QueueIq0);
      PortAlu1, PortMdu:   return int'(QueueIq1);
      PortLoad, PortStore: return int'(QueueMq);
      PortFp:              return int'(QueueFq);
      default:             return -1;
    endcase
  endfunction

  // A dispatched group writes no more entries to a queue than its free entries two cycles
  // earlier hold after the writes of the two groups dispatched before it
  function automatic void check_queue_writes();
    int writes[NumQueues];
    writes = '{default: 0};
    if (dispatch.valid) begin
      for (int slot = 0; slot < Width; slot++) begin
        int queue_id;
        queue_id = port_queue_model(dispatch.slot[slot].port);
        if (dispatch.slot[slot].valid && queue_id >= 0) writes[queue_id]++;
      end
    end
    for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
      int room;
      room = queue_free_seen[1][queue_id] - queue_writes[0][queue_id] - queue_writes[1][queue_id];
      if (queue_free_seen[1][queue_id] >= 0 && writes[queue_id] > 0 && writes[queue_id] > room) begin
        report($sformatf("writes to queue %0d past its free entries", queue_id), room,
               writes[queue_id]);
      end
      queue_writes[1][queue_id] = queue_writes[0][queue_id];
      queue_writes[0][queue_id] = writes[queue_id];
      queue_free_seen[1][queue_id] = queue_free_seen[0][queue_id];
      queue_free_seen[0][queue_id] = int'(queue_free[queue_id]);
    end
  endfunction

  // Compare the engine's maps with the model once recovery has landed
  function automatic void check_maps();
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (blocked_until[thread] + 1 >= cycle) continue;
      for (int arch = 0; arch < NumArchRegs; arch++) begin
        if (int'(dut.int_map[thread][arch]) != model_int_map[thread][arch]) begin
          report($sformatf("thread %0d map of x%0d", thread, arch), model_int_map[thread][arch],
                 dut.int_map[thread][arch]);
        end
        if (int'(dut.fp_map[thread][arch]) != model_fp_map[thread][arch]) begin
          report($sformatf("thread %0d map of f%0d", thread, arch), model_fp_map[thread][arch],
                 dut.fp_map[thread][arch]);
        end
      end
    end
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    model_reset();
    choice_reset();
    flush = '0;
    restore = '0;
    walk = '0;
    cp_release = '0;
    commit_release = '0;
    sq_rewind = '0;
    sq_release = '0;
    thread_block = '0;
    wakeup = '0;
    replay_apply = '0;
    rob_alloc = '0;
    front_end_on = 1'b0;
    drive_neighbours();
    repeat (3) begin
      @(negedge clk);
      if (dispatch.valid || fe_accept != '0) report("transfer in reset", 0, 1);
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (dispatch.valid || fe_accept != '0) report("transfer in the first cycle after reset", 0, 1);
  endtask

  // Nothing left in flight in the model, and every register back in the free lists
  function automatic bit drained();
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (rob[thread].size() != 0 || int_regs[thread] != '0 || fp_regs[thread] != '0) return 1'b0;
    end
    return walk_pending.size() == 0 && $countones(dut.int_free) == NumIntPregs - IntFirstFree &&
        $countones(dut.fp_free) == NumFpPregs - FpFirstFree;
  endfunction

  // Stop the front end, retire everything and check that every register came back. The
  // drain ends once nothing is left, after a few cycles more to see that it stays so.
  task automatic drain_and_check(string name);
    front_end_on = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) fe_queue[thread].delete();
    fe_valid = '0;
    mispredict_rate = 0;
    quick_mispredict = 0;
    for (int waited = 0; waited < DrainLimit && !drained(); waited++) run(1);
    run(DrainSettle);
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (rob[thread].size() != 0)
        report($sformatf("thread %0d not drained", thread), 0, rob[thread].size());
      if (int_regs[thread] != '0)
        report($sformatf("integer registers of thread %0d", thread), 0, int_regs[thread]);
      if (fp_regs[thread] != '0)
        report($sformatf("FP registers of thread %0d", thread), 0, fp_regs[thread]);
    end
    if ($countones(dut.int_free) != NumIntPregs - IntFirstFree) begin
      report("free integer registers after drain", NumIntPregs - IntFirstFree, $countones(
             dut.int_free));
    end
    if ($countones(dut.fp_free) != NumFpPregs - FpFirstFree) begin
      report("free FP registers after drain", NumFpPregs - FpFirstFree, $countones(dut.fp_free));
    end
    if (test_errors == 0) begin
      passed++;
      $display(
          "  pass %s: %0d groups, %0d squashed in R2, %0d restores, %0d walks, %0d branches without checkpoint",
          name, dispatched, r2_squashes, restores, walks, no_cp_branches);
    end
  endtask

  task automatic begin_test(string name, int seed, thread_mask_t threads);
    $display("test %s seed %0d from cycle %0d", name, seed, cycle);
    void'($urandom(seed));
    test_errors = 0;
    test_name = name;
    dispatched = 0;
    restores = 0;
    walks = 0;
    no_cp_branches = 0;
    r2_squashes = 0;
    renamed = 0;
    renamed_by = '{default: 0};
    cycles_at_cap = 0;
    uneven_shares = 1'b0;
    rob_minimum_all = 0;
    rename_age = rename_age_t'(16);
    idle_rate = 10;
    tight_queues = 1'b1;
    alu_skew_from = -1;
    hold_commit = 1'b0;
    rows_before = -1;
    rows_last = -1;
    rows_opened = '0;
    accepted_last = '{default: 0};
    tail_groups = 0;
    queue_writes = '{default: '{default: 0}};
    queue_free_seen = '{default: '{default: -1}};
    poison_rate = 0;
    mode_static = 1'b0;
    plain_uops = 1'b0;
    short_groups = 1'b0;
    exact_eligibility = 1'b0;
    choice_clear_counts();
    apply_reset();
    active = threads;
    front_end_on = 1'b1;
  endtask

  int seeds[] = '{3, 11, 97, 2024, 31337};

  // Tests named in +only (words joined by underscores, names by commas), every test without it
  string only_tests;

  function automatic bit selected(string name);
    string wanted;
    string list;
    if (only_tests == "") return 1'b1;
    wanted = {",", name, ","};
    foreach (wanted[index]) if (wanted[index] == " ") wanted[index] = "_";
    list = {",", only_tests, ","};
    for (int index = 0; index + wanted.len() <= list.len(); index++) begin
      if (list.substr(index, index + wanted.len() - 1) == wanted) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stop on a name in +only that is no test, as a run of fewer tests would pass
  task automatic check_only_tests();
    string names[] = '{"bandwidth", "flush_in_R1_and_R2", "threads", "shares", "alu_port_order",
                       "reorder_buffer_rows", "reorder_buffer_tail", "load_status", "choice_ties",
                       "choice_in_flight", "choice_static", "choice_age", "choice_age_write"};
    string name;
    bit known;
    if (only_tests == "") return;
    name = "";
    for (int index = 0; index <= only_tests.len(); index++) begin
      if (index == only_tests.len() || only_tests[index] == ",") begin
        known = 1'b0;
        foreach (names[entry]) if (names[entry] == name) known = 1'b1;
        if (!known) begin
          $display("tb_rename: unknown part %s", name);
          $finish;
        end
        name = "";
      end else begin
        name = {name, string'(only_tests[index])};
      end
    end
  endtask

  // Rename bandwidth of one thread of independent ALU micro-ops
  task automatic test_bandwidth(int seed);
    int start;
    begin_test("bandwidth", seed, thread_mask_t'(1));
    branch_rate = 0;
    mispredict_rate = 0;
    quick_mispredict = 0;
    exception_rate = 0;
    alu_only = 1'b1;
    idle_rate = 0;
    tight_queues = 1'b0;
    run(20);
    start = renamed;
    run(200);
    $display("  %0d micro-ops renamed in 200 cycles", renamed - start);
    // The two-thread build has too few spare registers to sustain the rate
    if (IntSpare >= 64 && renamed - start < 780) begin
      report("micro-ops renamed in 200 cycles", 780, renamed - start);
    end
    alu_only = 1'b0;
    drain_and_check("bandwidth");
  endtask

  // Thread choice under plain micro-ops that never meet a limit
  task automatic begin_choice_test(string name, int seed);
    begin_test(name, seed, '1);
    branch_rate = 0;
    mispredict_rate = 0;
    quick_mispredict = 0;
    exception_rate = 0;
    tight_queues = 1'b0;
    plain_uops = 1'b1;
    short_groups = 1'b1;
    exact_eligibility = 1'b1;
  endtask

  task automatic end_choice_test(string name);
    $display("  choice: %0d cycles, %0d ties, R1 decided %0d, R2 decided %0d, static order %0d, aged %0d (%0d against the counts, %0d equal ages)",
             choice_cycles, choice_ties, r1_decides, r2_decides, static_differs, aged_choices,
             aged_differs, aged_ties);
    if (longest_wait != 0) begin
      $display("  age guard: longest run of passes %0d, bound %0d", longest_wait, longest_wait_bound);
    end
    plain_uops = 1'b0;
    short_groups = 1'b0;
    exact_eligibility = 1'b0;
    drain_and_check(name);
    mode_static = 1'b0;
  endtask

  // Ties between threads with equal counts, after every winner
  task automatic test_choice_ties(int seed);
    begin_choice_test("choice ties", seed);
    idle_rate = 40;
    run(400);
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (tie_after[thread] == 0) begin
        report($sformatf("ties decided by the pointer after thread %0d won", thread), 1, 0);
      end
    end
    end_choice_test("choice ties");
  endtask

  // Counts of the groups in R1 and R2, with commits held in turns
  task automatic test_choice_in_flight(int seed);
    begin_choice_test("choice in flight", seed);
    idle_rate = 20;
    repeat (8) begin
      hold_commit = 1'b1;
      run(20);
      hold_commit = 1'b0;
      run(30);
    end
    if (r1_decides == 0) report("choices decided by one micro-op in R1", 1, 0);
    if (r2_decides == 0) report("choices decided by one micro-op in R2", 1, 0);
    end_choice_test("choice in flight");
  endtask

  // Round-robin choice of static mode
  task automatic test_choice_static(int seed);
    begin_choice_test("choice static", seed);
    mode_static = 1'b1;
    idle_rate   = 40;
    run(400);
    if (static_differs == 0) report("choices where static mode overrides the counts", 1, 0);
    end_choice_test("choice static");
  endtask

  // Age guard under the reset ROB minimum, commits held in turns so counts differ
  task automatic test_choice_age(int seed, int limit, bit static_mode, int needed);
    string name;
    name = $sformatf("choice age %0d%s", limit, static_mode ? " static" : "");
    begin_choice_test(name, seed);
    rob_minimum_all = int'(share_reset(ResRob).minimum);
    rename_age = rename_age_t'(limit);
    mode_static = static_mode;
    idle_rate = 10;

    // Check eligibility one way in static mode
    // A limit below 3 lets the guard reorder static choices, so a thread can fill its
    // quarter and wait for room, which this testbench's eligibility does not model.
    if (static_mode) exact_eligibility = 1'b0;
    repeat (10) begin
      hold_commit = 1'b1;
      run(15);
      hold_commit = 1'b0;
      run(25);
    end
    if (aged_differs < needed) report("choices that the age guard decided against the counts", needed, aged_differs);
    end_choice_test(name);
    rob_minimum_all = 0;
    rename_age = rename_age_t'(16);
  endtask

  // Age limit written in mid-traffic, each limit held for a few rounds of held commits
  task automatic test_choice_age_write(int seed);
    int limits[] = '{1, 2, 3, 255, 4, 2, 0, 1, 3, 16};
    begin_choice_test("choice age write", seed);
    rob_minimum_all = int'(share_reset(ResRob).minimum);
    mode_static = 1'b0;
    idle_rate = 10;
    foreach (limits[index]) begin
      $display("  age limit %0d from cycle %0d", limits[index], cycle);
      repeat (3) begin
        hold_commit = 1'b1;
        run(15);
        rename_age = rename_age_t'(limits[index]);
        hold_commit = 1'b0;
        run(25);
      end
    end
    if (aged_differs == 0) report("choices that the age guard decided against the counts", 1, 0);
    end_choice_test("choice age write");
    rob_minimum_all = 0;
    rename_age = rename_age_t'(16);
  endtask

  initial begin
    rename_age = rename_age_t'(16);
    rob_minimum_all = 0;
    passed = 0;
    cycle = 0;
    branch_rate = 15;
    mispredict_rate = 0;
    quick_mispredict = 0;
    exception_rate = 0;
    if (!$value$plusargs("only=%s", only_tests)) only_tests = "";
    check_only_tests();
    if (selected("bandwidth")) test_bandwidth(seeds[0]);
    foreach (seeds[index]) begin
      // One thread, back-to-back groups, flushes while younger groups sit in R1 and R2
      if (selected("flush in R1 and R2")) begin
        begin_test("flush in R1 and R2", seeds[index], thread_mask_t'(1));
        branch_rate = 25;
        mispredict_rate = 0;
        quick_mispredict = 60;
        exception_rate = 0;
        run(500);
        drain_and_check("flush in R1 and R2");
      end

      // Every thread, random flushes, exceptions and checkpoint exhaustion
      if (selected("threads")) begin
        begin_test("threads", seeds[index], '1);
        branch_rate = 30;
        mispredict_rate = 3;
        quick_mispredict = 20;
        exception_rate = 5;
        run(750);
        drain_and_check("threads");
      end

      // Every thread under uneven shares, checked every cycle
      if (selected("shares")) begin
        begin_test("shares", seeds[index], '1);
        uneven_shares = 1'b1;
        branch_rate = 20;
        mispredict_rate = 3;
        quick_mispredict = 10;
        exception_rate = 2;
        run(750);
        $display("  %0d cycles with a thread at its integer, FP or ROB cap", cycles_at_cap);
        if (cycles_at_cap == 0) report("cycles with a thread at a cap", 1, 0);
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (renamed_by[thread] < 100) begin
            report($sformatf("micro-ops of thread %0d renamed under its share", thread), 100,
                   renamed_by[thread]);
          end
        end
        drain_and_check("shares");
      end
    end

    // ALU port order with one ALU port far more loaded than the others
    if (selected("alu port order")) begin
      begin_test("alu port order", seeds[1], '1);
      branch_rate = 15;
      mispredict_rate = 0;
      quick_mispredict = 0;
      exception_rate = 0;
      alu_skew_from = cycle;
      run(600);
      drain_and_check("alu port order");
      alu_skew_from = -1;
    end

    // Fill the reorder buffer with micro-ops that hold no register until no row is left
    if (selected("reorder buffer rows")) begin
      begin_test("reorder buffer rows", seeds[2], '1);
      branch_rate = 0;
      exception_rate = 1000;
      tight_queues = 1'b0;
      hold_commit = 1'b1;
      run(400);
      if (rob_free_rows != '0) report("free rows left with commits held", 0, rob_free_rows);
      hold_commit = 1'b0;
      drain_and_check("reorder buffer rows");
      exception_rate = 0;
    end

    // One thread of short groups without registers, commits held three cycles in four once
    // the reorder buffer is full, so the thread's groups follow each other into its last rows
    if (selected("reorder buffer tail")) begin
      begin_test("reorder buffer tail", seeds[4], thread_mask_t'(1));
      branch_rate = 0;
      tight_queues = 1'b0;
      plain_uops = 1'b1;
      short_groups = 1'b1;
      idle_rate = 0;
      hold_commit = 1'b1;
      run(200);
      if (rob_free_rows != '0) report("free rows left with commits held", 0, rob_free_rows);
      repeat (750) begin
        hold_commit = $urandom_range(3) != 0;
        run(1);
      end
      hold_commit = 1'b0;
      $display("  %0d back-to-back groups with at most one free row left", tail_groups);
      if (tail_groups < 100) begin
        report("back-to-back groups with at most one free row left", 100, tail_groups);
      end
      plain_uops = 1'b0;
      short_groups = 1'b0;
      drain_and_check("reorder buffer tail");
    end

    // Loads that wake their registers early, with hits, misses and conflicts two cycles later
    if (selected("load status")) begin
      begin_test("load status", seeds[3], '1);
      branch_rate = 15;
      mispredict_rate = 2;
      quick_mispredict = 10;
      exception_rate = 0;
      poison_rate = 50;
      run(1000);
      poison_rate = 0;
      drain_and_check("load status");
    end

    // Thread choice against the reference
    if (selected("choice ties")) test_choice_ties(seeds[0]);
    if (selected("choice in flight")) test_choice_in_flight(seeds[1]);
    if (selected("choice static")) test_choice_static(seeds[2]);
    if (selected("choice age")) begin
      test_choice_age(seeds[3], 1, 1'b0, 1);
      test_choice_age(seeds[4], 2, 1'b0, 1);
      test_choice_age(seeds[0], 3, 1'b0, 1);
      test_choice_age(seeds[4], 16, 1'b0, 0);
      test_choice_age(seeds[0], 255, 1'b0, 0);
      test_choice_age(seeds[1], 0, 1'b0, 0);
      test_choice_age(seeds[3], 1, 1'b1, 0);
      test_choice_age(seeds[2], 2, 1'b1, 0);
      test_choice_age(seeds[1], 3, 1'b1, 0);
    end
    if (selected("choice age write")) test_choice_age_write(seeds[2]);

    $display("%0d passed, 0 failed", passed);
    $finish;
  end

endmodule
