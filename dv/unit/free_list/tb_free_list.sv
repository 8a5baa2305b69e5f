// Free-list unit testbench

module tb_free_list;
  import ysmt_pkg::*;

`ifdef TB_FP
  localparam int unsigned NumPregs = NumFpPregs;
  localparam reg_class_e RegClass = RegFp;
  localparam int unsigned FirstMapped = 0;
  localparam int unsigned MappedPerThread = NumArchRegs;
`else
  localparam int unsigned NumPregs = NumIntPregs;
  localparam reg_class_e RegClass = RegInt;
  localparam int unsigned FirstMapped = 1;
  localparam int unsigned MappedPerThread = NumArchRegs - 1;
`endif
  localparam int unsigned NumReleases = 3 * Width;
  localparam int unsigned FirstFree = FirstMapped + MappedPerThread * NumThreads;
  localparam int unsigned MaxErrorPrints = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Stimulus
  thread_t alloc_thread;
  count_t alloc_count;
  preg_release_t [NumReleases-1:0] release_list;
  preg_t [Width-1:0] mask_preg;
  logic [Width-1:0][NumCheckpoints-1:0] mask_set;
  logic [Width-1:0] mask_slot;
  logic [Width-1:0] mask_after;
  logic [NumCheckpoints-1:0] mask_thread;
  logic [NumCheckpoints-1:0] mask_new;
  logic [NumCheckpoints-1:0] mask_clear;
  restore_t restore;

  // Responses
  preg_t [Width-1:0] cand;
  count_t cand_count;
  count_t cand_count_next;
  logic cand_any_next;
  logic [NumThreads-1:0][PregW:0] thread_regs;
  logic [NumPregs-1:0] free;

  ysmt_free_list #(
      .NumPregs       (NumPregs),
      .RegClass       (RegClass),
      .FirstMapped    (FirstMapped),
      .MappedPerThread(MappedPerThread),
      .NumReleases    (NumReleases)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_thread_i   (alloc_thread),
      .alloc_count_i    (alloc_count),
      .cand_o           (cand),
      .cand_count_o     (cand_count),
      .cand_count_next_o(cand_count_next),
      .cand_any_next_o  (cand_any_next),
      .release_i        (release_list),
      .mask_preg_i      (mask_preg),
      .mask_slot_i      (mask_slot),
      .mask_after_i     (mask_after),
      .mask_thread_i    (mask_thread),
      .mask_new_i       (mask_new),
      .mask_clear_i     (mask_clear),
      .restore_i        (restore),
      .thread_regs_o    (thread_regs),
      .free_o           (free)
  );
  always #5 clk = ~clk;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_n = 1'b0;

  // Reference model: register states, owners, masks and counts
  typedef enum int {
    StateFree,
    StateHeld,
    StatePending
  } reg_state_e;

  reg_state_e model_state[NumPregs];
  int model_owner[NumPregs];
  bit model_mask[NumCheckpoints][NumPregs];
  int model_count[NumThreads];
  int lag_size;
  int lag_thread;
  bit cp_live[NumCheckpoints];
  int cp_thread[NumCheckpoints];

  // Registers allocated last cycle, dispatched or squashed this cycle
  int pending_preg[$];
  int pending_thread;

  // Test bookkeeping
  int errors;
  int test_errors;
  int cycle;
  int total_allocs;
  int test_start_cycle;
  int restores;
  int wide_frees;
  int full_allocs;
  int passed;
  int failed;
  int prev_free;
  int prev_alloc;
  bit prev_valid;
  count_t prev_count_next;
  logic prev_any_next;

  // Traffic knobs
  int knob_alloc;
  int knob_release;
  int knob_restore;
  int knob_checkpoint;
  int knob_squash;
  bit knob_hold_frees;

  function automatic void report(string what, int expected, int seen);
    errors++;
    test_errors++;
    if (test_errors <= MaxErrorPrints) begin
      $display("  ERROR cycle %0d: %s, expected %0d, seen %0d", cycle, what, expected, seen);
    end
  endfunction

  function automatic int model_free_count();
    int count = 0;
    for (int preg = 0; preg < NumPregs; preg++) begin
      if (model_state[preg] == StateFree) count++;
    end
    return count;
  endfunction

  function automatic void model_reset();
    for (int preg = 0; preg < NumPregs; preg++) begin
      model_state[preg] = (preg >= FirstFree) ? StateFree : StateHeld;
      model_owner[preg] = (preg >= FirstMapped && preg < FirstFree) ?
          (preg - FirstMapped) / MappedPerThread : 0;
      for (int cp = 0; cp < NumCheckpoints; cp++) model_mask[cp][preg] = 1'b0;
    end
    for (int thread = 0; thread < NumThreads; thread++) model_count[thread] = 0;
    lag_size   = 0;
    lag_thread = 0;
    for (int cp = 0; cp < NumCheckpoints; cp++) cp_live[cp] = 1'b0;
    pending_preg.delete();
    prev_valid = 1'b0;
  endfunction

  function automatic void drive_idle();
    alloc_thread = '0;
    alloc_count = '0;
    release_list = '0;
    mask_preg = '0;
    mask_set = '0;
    mask_slot = '0;
    mask_after = '0;
    mask_thread = '0;
    mask_new = '0;
    mask_clear = '0;
    restore = '0;
  endfunction

  // Compare the outputs with the model at the start of a cycle
  function automatic void check_outputs();
    int seen[NumPregs];
    int free_count;
    free_count = model_free_count();
    if (cand_count > count_t'(Width)) report("candidate count above width", Width, cand_count);
    for (int slot = 0; slot < Width; slot++) seen[cand[slot]] = 0;
    for (int slot = 0; slot < int'(cand_count); slot++) begin
      if (model_state[cand[slot]] != StateFree) report("candidate is not free", 1, cand[slot]);
      if (seen[cand[slot]] != 0) report("candidate offered twice", 0, cand[slot]);
      seen[cand[slot]] = 1;
    end
    for (int preg = 0; preg < NumPregs; preg++) begin
      if (free[preg] != (model_state[preg] == StateFree)) begin
        report($sformatf("free bit of register %0d", preg), model_state[preg] == StateFree,
               free[preg]);
      end
    end
    // A restore reaches the counters one cycle after its registers are freed
    for (int thread = 0; thread < NumThreads; thread++) begin
      int expected = model_count[thread] + ((thread == lag_thread) ? lag_size : 0);
      if (int'(thread_regs[thread]) != expected) begin
        report($sformatf("registers in flight of thread %0d", thread), expected,
               thread_regs[thread]);
      end
    end

    // Next-cycle counts given in the previous cycle
    if (prev_valid) begin
      if (cand_count != prev_count_next)
        report("next candidate count", prev_count_next, cand_count);
      if (prev_any_next != (cand_count != '0)) begin
        report("next candidate flag", cand_count != '0, prev_any_next);
      end
    end

    // Offered count depends only on how many registers are free
    if (prev_valid) begin
      int expected = prev_free - prev_alloc;
      if (expected > Width) expected = Width;
      if (int'(cand_count) < expected) report("allocation bandwidth", expected, cand_count);
    end
  endfunction

  function automatic int pick_live_checkpoint(int thread);
    int choices[$];
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      if (cp_live[cp] && (thread < 0 || cp_thread[cp] == thread)) choices.push_back(cp);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic int pick_free_checkpoint();
    int choices[$];
    int per_thread[NumThreads];
    for (int thread = 0; thread < NumThreads; thread++) per_thread[thread] = 0;
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      if (cp_live[cp]) per_thread[cp_thread[cp]]++;
    end
    if (per_thread[pending_thread] >= MaxCheckpointsPerThread) return -1;
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      if (!cp_live[cp]) choices.push_back(cp);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // One cycle: check, plan and drive, clock, update the model
  task automatic step();
    int restore_cp;
    int new_cp;
    int split;
    int release_count;
    int released[$];
    int freed_by_restore[$];
    int candidates[$];
    int allocated[$];
    int new_thread;
    int restore_size;
    bit squash;
    bit clear_now[NumCheckpoints];

    @(negedge clk);
    check_outputs();
    drive_idle();
    for (int cp = 0; cp < NumCheckpoints; cp++) clear_now[cp] = 1'b0;

    // Dispatch or squash last cycle's allocations
    squash = ($urandom_range(99) < knob_squash);
    new_cp = -1;
    split  = 0;
    if (pending_preg.size() != 0 && !squash && $urandom_range(99) < knob_checkpoint) begin
      new_cp = pick_free_checkpoint();
      split  = $urandom_range(pending_preg.size());
    end
    foreach (pending_preg[index]) begin
      if (squash) begin
        released.push_back(pending_preg[index]);
      end else begin
        mask_preg[index]  = PregW'(pending_preg[index]);
        mask_slot[index]  = 1'b1;
        mask_after[index] = index >= split;
        for (int cp = 0; cp < NumCheckpoints; cp++) begin
          mask_set[index][cp] = cp_live[cp] && cp_thread[cp] == pending_thread;
          mask_thread[cp] = cp_live[cp] && cp_thread[cp] == pending_thread;
        end
        if (new_cp >= 0) mask_new[new_cp] = 1'b1;
        if (new_cp >= 0 && index >= split) mask_set[index][new_cp] = 1'b1;
      end
    end

    // Restore a checkpoint and release younger ones of its thread
    restore_cp = -1;
    if ($urandom_range(99) < knob_restore) restore_cp = pick_live_checkpoint(-1);
    if (restore_cp >= 0) begin
      restore.valid = 1'b1;
      restore.thread = ThreadW'(cp_thread[restore_cp]);
      restore.cp_id = CpIdW'(restore_cp);
      clear_now[restore_cp] = 1'b1;
      for (int cp = 0; cp < NumCheckpoints; cp++) begin
        if (cp_live[cp] && cp_thread[cp] == cp_thread[restore_cp] && $urandom_range(1) == 1) begin
          clear_now[cp] = 1'b1;
        end
      end
      for (int preg = 0; preg < NumPregs; preg++) begin
        if (model_mask[restore_cp][preg]) freed_by_restore.push_back(preg);
      end
    end

    // Resolve a checkpoint correctly
    if ($urandom_range(99) < knob_checkpoint) begin
      int cp = pick_live_checkpoint(-1);
      if (cp >= 0 && cp != new_cp) clear_now[cp] = 1'b1;
    end

    // Release held registers, keeping every thread's count above its masked and pending ones
    if (!knob_hold_frees) begin
      int budget[NumThreads];
      bit masked[  NumPregs];
      for (int thread = 0; thread < NumThreads; thread++) budget[thread] = model_count[thread];
      for (int preg = 0; preg < NumPregs; preg++) begin
        masked[preg] = 1'b0;
        for (int cp = 0; cp < NumCheckpoints; cp++) begin
          if (cp_live[cp] && model_mask[cp][preg]) masked[preg] = 1'b1;
        end
        if (masked[preg] || model_state[preg] == StatePending) budget[model_owner[preg]]--;
      end
      for (int preg = 0; preg < NumPregs; preg++) begin
        if (preg >= FirstMapped && model_state[preg] == StateHeld &&
            !(restore_cp >= 0 && model_mask[restore_cp][preg])) begin
          candidates.push_back(preg);
        end
      end
      candidates.shuffle();
      release_count = $urandom_range(knob_release);
      foreach (candidates[index]) begin
        if (released.size() >= NumReleases || release_count == 0) break;
        if (masked[candidates[index]]) begin
          released.push_back(candidates[index]);
          release_count--;
        end else if (budget[model_owner[candidates[index]]] > 0) begin
          budget[model_owner[candidates[index]]]--;
          released.push_back(candidates[index]);
          release_count--;
        end
      end
    end
    released.shuffle();
    foreach (released[index]) begin
      release_list[index].valid  = 1'b1;
      release_list[index].rclass = RegClass;
      release_list[index].preg   = PregW'(released[index]);
    end

    // Releases of the other class must be ignored
    for (int index = released.size(); index < NumReleases; index++) begin
      if ($urandom_range(3) == 0) begin
        release_list[index].valid  = 1'b1;
        release_list[index].rclass = (RegClass == RegInt) ? RegFp : RegInt;
        release_list[index].preg   = PregW'($urandom_range(NumPregs - 1));
      end
    end

    // Allocate from the offered candidates
    new_thread = $urandom_range(NumThreads - 1);
    if ($urandom_range(99) < knob_alloc) begin
      alloc_count = (knob_alloc >= 100) ? cand_count : count_t'($urandom_range(int'(cand_count)));
    end
    alloc_thread = ThreadW'(new_thread);
    for (int slot = 0; slot < int'(alloc_count); slot++) allocated.push_back(cand[slot]);
    for (int cp = 0; cp < NumCheckpoints; cp++) mask_clear[cp] = clear_now[cp];

    #1;
    prev_count_next = cand_count_next;
    prev_any_next = cand_any_next;
    prev_free = model_free_count();
    prev_alloc = allocated.size();
    prev_valid = 1'b1;

    @(posedge clk);
    #1;

    // Apply frees, clearing them from every mask
    restore_size = freed_by_restore.size();
    foreach (freed_by_restore[index]) released.push_back(freed_by_restore[index]);
    foreach (released[index]) begin
      int preg = released[index];
      if (model_state[preg] == StateFree) report("testbench freed a free register", 0, preg);
      model_state[preg] = StateFree;
      model_count[model_owner[preg]]--;
      for (int cp = 0; cp < NumCheckpoints; cp++) model_mask[cp][preg] = 1'b0;
    end

    // Apply allocations, owners and counts
    foreach (allocated[index]) begin
      model_state[allocated[index]] = StatePending;
      model_owner[allocated[index]] = new_thread;
    end
    model_count[new_thread] += allocated.size();
    total_allocs += allocated.size();

    // Apply mask sets, then releases of checkpoints
    if (!squash) begin
      foreach (pending_preg[index]) begin
        for (int cp = 0; cp < NumCheckpoints; cp++) begin
          if (mask_set[index][cp]) model_mask[cp][pending_preg[index]] = 1'b1;
        end
        model_state[pending_preg[index]] = StateHeld;
      end
      if (new_cp >= 0) begin
        cp_live[new_cp]   = 1'b1;
        cp_thread[new_cp] = pending_thread;
      end
    end
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      if (clear_now[cp]) begin
        cp_live[cp] = 1'b0;
        for (int preg = 0; preg < NumPregs; preg++) model_mask[cp][preg] = 1'b0;
      end
    end
    pending_preg   = allocated;
    pending_thread = new_thread;

    if (restore_cp >= 0) restores++;
    if (released.size() > NumReleases) wide_frees++;
    if (allocated.size() == Width) full_allocs++;
    lag_size   = restore_size;
    lag_thread = (restore_cp >= 0) ? cp_thread[restore_cp] : 0;
    cycle++;
  endtask

  task automatic apply_reset(int cycles);
    #2 rst_n = 1'b0;
    drive_idle();
    repeat (cycles) begin
      @(negedge clk);
      if (cand_count != '0) report("candidates offered in reset", 0, cand_count);
      if (thread_regs != '0) report("counts in reset", 0, 0);
    end
    rst_n = 1'b1;
    model_reset();
    #1;
    if (cand_count != '0)
      report("candidates offered in the first cycle after reset", 0, cand_count);
  endtask

  function automatic void set_knobs(int alloc, int release_max, int restore_rate, int checkpoint,
                                    int squash, bit hold_frees);
    knob_alloc = alloc;
    knob_release = release_max;
    knob_restore = restore_rate;
    knob_checkpoint = checkpoint;
    knob_squash = squash;
    knob_hold_frees = hold_frees;
  endfunction

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  task automatic begin_test(string name, int seed);
    test_errors = 0;
    test_start_cycle = cycle;
    restores = 0;
    wide_frees = 0;
    full_allocs = 0;
    void'($urandom(seed));
    $display("test %s seed %0d", name, seed);
  endtask

  task automatic end_test(string name, int seed);
    if (test_errors == 0) begin
      passed++;
      $display(
          "  pass %s seed %0d: %0d cycles, %0d with four allocations, %0d restores, %0d with more than %0d frees",
          name, seed, cycle - test_start_cycle, full_allocs, restores, wide_frees, NumReleases);
    end else begin
      failed++;
      $display("  FAIL %s seed %0d (%0d errors)", name, seed, test_errors);
    end
  endtask

  // Random traffic from a random state, with a reset in the middle
  task automatic test_random(int seed);
    begin_test("random", seed);
    apply_reset(1 + $urandom_range(3));
    set_knobs(70, 4, 3, 20, 5, 1'b0);
    run_cycles(200 + $urandom_range(400));
    apply_reset(2);
    set_knobs(90, 6, 5, 30, 5, 1'b0);
    run_cycles(3000);
    set_knobs(100, 12, 10, 40, 10, 1'b0);
    run_cycles(2000);
    end_test("random", seed);
  endtask

  // Drain every free register back to back, then free many at once
  task automatic test_drain(int seed);
    begin_test("drain", seed);
    apply_reset(2);
    set_knobs(30, 4, 0, 30, 0, 1'b0);
    run_cycles(100 + $urandom_range(200));
    set_knobs(100, 0, 0, 50, 0, 1'b1);
    run_cycles(NumPregs / Width + 8);
    if (model_free_count() != 0 || cand_count != '0) begin
      report("pool not drained", 0, model_free_count());
    end
    set_knobs(0, 12, 100, 0, 0, 1'b0);
    run_cycles(4);
    set_knobs(100, 12, 20, 30, 10, 1'b0);
    run_cycles(1000);
    end_test("drain", seed);
  endtask

  // Leave the free registers in one place and check the offered count
  task automatic test_placement(int seed, int region);
    int keep;
    begin_test($sformatf("placement %0d", region), seed);
    apply_reset(2);
    set_knobs(100, 0, 0, 0, 0, 1'b1);
    run_cycles(NumPregs / Width + 8);
    set_knobs(0, 0, 0, 0, 0, 1'b1);
    run_cycles(2);

    // Free up to twelve registers of the chosen region in one cycle
    @(negedge clk);
    drive_idle();
    keep = 0;
    for (int index = 0; index < NumPregs && keep < NumReleases; index++) begin
      int preg;
      unique case (region)
        0: preg = NumPregs - 1 - index;
        1: preg = FirstMapped + index;
        2: preg = FirstMapped + index * 7;
        default: preg = (NumPregs / 2) + index;
      endcase
      if (preg >= FirstMapped && preg < NumPregs && model_state[preg] == StateHeld &&
          model_count[model_owner[preg]] > 0) begin
        release_list[keep].valid = 1'b1;
        release_list[keep].rclass = RegClass;
        release_list[keep].preg = PregW'(preg);
        model_state[preg] = StateFree;
        model_count[model_owner[preg]]--;
        for (int cp = 0; cp < NumCheckpoints; cp++) model_mask[cp][preg] = 1'b0;
        keep++;
      end
    end
    prev_valid = 1'b0;
    @(posedge clk);
    #1;
    lag_size = 0;

    // Take them four per cycle
    set_knobs(100, 0, 0, 0, 0, 1'b1);
    run_cycles(keep / Width + 4);
    if (model_free_count() != 0)
      report("registers left after placement drain", 0, model_free_count());
    end_test($sformatf("placement %0d", region), seed);
  endtask

  int seeds[] = '{1, 7, 42, 1234, 65537, 271828};

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    total_allocs = 0;
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    set_knobs(0, 0, 0, 0, 0, 1'b1);
    repeat (2) @(negedge clk);
    foreach (seeds[index]) test_random(seeds[index]);
    foreach (seeds[index]) test_drain(seeds[index]);
    for (int region = 0; region < 4; region++) test_placement(seeds[region], region);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
