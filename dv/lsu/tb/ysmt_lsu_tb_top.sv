// Load-store unit testbench top

`timescale 1ns / 1ps

module ysmt_lsu_tb_top;
  import ysmt_lsu_pkg::*;
  import ysmt_lsu_tb_pkg::*;

  localparam int unsigned ResetCycles = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Ports of the block
  lsu_dispatch_t                  dispatch;
  lsu_load_req_t                  load;
  lsu_store_req_t                 store;
  lsu_commit_t                    commit;
  lsu_flush_t     [NumThreads-1:0] flush;
  lsu_release_t   [NumThreads-1:0] release_out;
  lsu_status_t                    load_status;
  lsu_cpl_t                       load_cpl;
  lsu_cpl_t                       late_cpl;
  lsu_cpl_t                       store_cpl;
  logic                           slot_req;
  thread_mask_t                   careful;
  thread_mask_t                   write_error;
  dc_read_req_t                   dc_read_req;
  dc_read_resp_t                  dc_read_resp;
  dc_write_req_t                  dc_write_req;
  dc_write_resp_t                 dc_write_resp;
  dc_line_t                       dc_fill;
  dc_line_t                       dc_inval;

  ysmt_lsu u_lsu (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .dispatch_i   (dispatch),
    .load_i       (load),
    .store_i      (store),
    .commit_i     (commit),
    .flush_i      (flush),
    .release_o    (release_out),
    .load_status_o(load_status),
    .load_cpl_o   (load_cpl),
    .late_cpl_o   (late_cpl),
    .store_cpl_o  (store_cpl),
    .slot_req_o   (slot_req),
    .careful_o    (careful),
    .write_error_o(write_error),
    .dc_read_o    (dc_read_req),
    .dc_read_i    (dc_read_resp),
    .dc_write_o   (dc_write_req),
    .dc_write_i   (dc_write_resp),
    .dc_fill_i    (dc_fill),
    .dc_inval_i   (dc_inval)
  );
  always #5 clk = ~clk;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_n = 1'b0;

  // Models
  tb_cache     cache;
  tb_ref       ref_model;
  tb_core      core;
  tb_directed  directed;
  string       test_name;
  string       mode;
  int unsigned seed;
  int unsigned cycle;
  int unsigned max_cycles;
  int unsigned watchdog;
  int unsigned last_progress;
  int unsigned committed_before;
  bit          finishing;
  bit          scenes_done;
  int unsigned finish_at;

  // Resets of the block alone in mid-traffic
  int unsigned resets_wanted;
  int unsigned resets_done;
  int unsigned reset_gap;
  int unsigned reset_at;
  int unsigned reset_end;
  bit          first_cycle_dispatch;
  bit          first_cycle_load;

  // Cover events of this cycle, sampled at the next clock edge
  logic ev_forward_hit, ev_park_without_miss, ev_store_refetch, ev_load_refetch, ev_late_refetch;
  logic ev_careful_held, ev_merged_write, ev_write_error, ev_write_retry, ev_read_error;
  logic ev_misaligned_load, ev_misaligned_store, ev_range_load, ev_range_store, ev_killed_presented;
  logic ev_flush_commit, ev_two_flushes, ev_fence_pass_in_m, ev_careful_store_in_m, ev_careful_load_in_m;
  logic ev_write_before_read, ev_write_with_read, ev_write_after_read, ev_inval_in_m, ev_fill_in_w;
  logic ev_seq_wrap, ev_lq_full, ev_sq_full, ev_late, ev_conflict, ev_flush_all, ev_slot_req;
  logic ev_flush_dispatch;
  logic ev_reset_traffic, ev_first_cycle_access, ev_careful, ev_litmus_forbidden_reached;
  logic [NumSituations-1:0] ev_situation;

  // Figures of the target measurements
  int unsigned window_start, window_end;
  int unsigned window_loads, window_stores, window_writes, window_released, window_cycles;
  string       measure;
  bit          tracing;

  // Litmus tests
  string       litmus;
  bit          fences;
  int unsigned iterations;
  int unsigned iteration;
  int unsigned histogram[string];
  tb_op        litmus_loads[$];
  paddr_t      location_x, location_y;
  size_e       litmus_size;

  function automatic string fence_note();
    string note;
    note = fences ? " with fences" : "";
    return note;
  endfunction

  function automatic void fail_now(string message);
    ref_model.error(cycle, message);
  endfunction

  // Litmus program of one thread: kinds, locations and values in program order
  function automatic tb_op litmus_op(int unsigned thread, access_e kind, paddr_t addr, xlen_t value);
    tb_op op;
    op = new(thread, core.threads[thread].prog.size());
    core.shape(core.threads[thread], op, kind, addr, rand_range(0, core.delay_max));
    if (op.is_store()) op.data = value;
    core.threads[thread].prog.push_back(op);
    if (op.is_load()) litmus_loads.push_back(op);
    return op;
  endfunction

  function automatic access_e load_kind(size_e size);
    case (size)
      Size1: return KindLbu;
      Size2: return KindLhu;
      Size4: return KindLwu;
      default: return KindLd;
    endcase
  endfunction

  function automatic access_e store_kind(size_e size);
    case (size)
      Size1: return KindSb;
      Size2: return KindSh;
      Size4: return KindSw;
      default: return KindSd;
    endcase
  endfunction

  function automatic void litmus_fence(int unsigned thread);
    if (fences) void'(litmus_op(thread, KindFence, '0, '0));
  endfunction

  // Start one iteration of the litmus test on threads 0 and 1
  function automatic void litmus_start();
    access_e ld;
    access_e st;
    tb_op dummy;
    litmus_loads.delete();
    litmus_size = size_e'(rand_below(4));
    ld = load_kind(litmus_size);
    st = store_kind(litmus_size);
    location_x = cache.hot_base + paddr_t'(8 * rand_below(4));
    location_y = chance(50) ? cache.hot_base + paddr_t'(64 + 8 * rand_below(4)) :
                              cache.hot_base + paddr_t'(32 + 8 * rand_below(4));
    cache.poke(location_x, Size8, '0);
    cache.poke(location_y, Size8, '0);
    ref_model.clear_chains();
    case (litmus)
      "mp": begin
        dummy = litmus_op(0, st, location_x, 1);
        litmus_fence(0);
        dummy = litmus_op(0, st, location_y, 1);
        dummy = litmus_op(1, ld, location_y, 0);
        litmus_fence(1);
        dummy = litmus_op(1, ld, location_x, 0);
      end
      "sb": begin
        dummy = litmus_op(0, st, location_x, 1);
        litmus_fence(0);
        dummy = litmus_op(0, ld, location_y, 0);
        dummy = litmus_op(1, st, location_y, 1);
        litmus_fence(1);
        dummy = litmus_op(1, ld, location_x, 0);
      end
      "lb": begin
        dummy = litmus_op(0, ld, location_x, 0);
        litmus_fence(0);
        dummy = litmus_op(0, st, location_y, 1);
        dummy = litmus_op(1, ld, location_y, 0);
        litmus_fence(1);
        dummy = litmus_op(1, st, location_x, 1);
      end
      "corr": begin
        dummy = litmus_op(0, st, location_x, 1);
        dummy = litmus_op(1, ld, location_x, 0);
        litmus_fence(1);
        dummy = litmus_op(1, ld, location_x, 0);
      end
      "cowr": begin
        dummy = litmus_op(0, st, location_x, 1);
        litmus_fence(0);
        dummy = litmus_op(0, ld, location_x, 0);
        dummy = litmus_op(1, st, location_x, 2);
      end
      "coww": begin
        dummy = litmus_op(0, st, location_x, 1);
        litmus_fence(0);
        dummy = litmus_op(0, st, location_x, 2);
        dummy = litmus_op(1, ld, location_x, 0);
        litmus_fence(1);
        dummy = litmus_op(1, ld, location_x, 0);
      end
      "2p2w": begin
        dummy = litmus_op(0, st, location_x, 1);
        litmus_fence(0);
        dummy = litmus_op(0, st, location_y, 2);
        dummy = litmus_op(1, st, location_y, 1);
        litmus_fence(1);
        dummy = litmus_op(1, st, location_x, 2);
      end
      default: $fatal(1, "unknown litmus test %s", litmus);
    endcase
    for (int t = 0; t < 2; t++) begin
      core.threads[t].target = core.threads[t].prog.size();
      core.threads[t].start_cycle = cycle + 1 + rand_below(12);
    end
  endfunction

  function automatic xlen_t final_value(paddr_t addr);
    xlen_t value;
    value = '0;
    for (int i = 0; i < (1 << litmus_size); i++) value[8*i+:8] = cache.read_byte(addr + paddr_t'(i));
    return value;
  endfunction

  // Outcome of one iteration and whether RVWMO allows it
  function automatic void litmus_check();
    xlen_t r1, r2, x, y;
    string outcome;
    bit forbidden;
    r1 = litmus_loads.size() > 0 ? litmus_loads[0].result : '0;
    r2 = litmus_loads.size() > 1 ? litmus_loads[1].result : '0;
    foreach (litmus_loads[i]) begin
      // The committed op of each load is the last one in its program slot
      litmus_loads[i] = core.threads[litmus_loads[i].thread].prog[litmus_loads[i].index];
    end
    r1 = litmus_loads.size() > 0 ? litmus_loads[0].result : '0;
    r2 = litmus_loads.size() > 1 ? litmus_loads[1].result : '0;
    x = final_value(location_x);
    y = final_value(location_y);
    forbidden = 1'b0;
    case (litmus)
      "mp": begin
        outcome = $sformatf("r1=%0d r2=%0d", r1, r2);
        forbidden = fences && r1 == 1 && r2 == 0;
      end
      "sb": begin
        outcome = $sformatf("r1=%0d r2=%0d", r1, r2);
        forbidden = fences && r1 == 0 && r2 == 0;
      end
      "lb": begin
        outcome = $sformatf("r1=%0d r2=%0d", r1, r2);
        forbidden = fences && r1 == 1 && r2 == 1;
      end
      "corr": begin
        outcome = $sformatf("r1=%0d r2=%0d", r1, r2);
        forbidden = r1 == 1 && r2 == 0;
      end
      "cowr": begin
        outcome = $sformatf("r1=%0d x=%0d", r1, x);
        forbidden = r1 == 0 || (r1 == 2 && x == 1);
      end
      "coww": begin
        outcome = $sformatf("r1=%0d r2=%0d x=%0d", r1, r2, x);
        forbidden = x != 2 || r1 > r2;
      end
      default: begin
        outcome = $sformatf("x=%0d y=%0d", x, y);
        forbidden = fences && x == 1 && y == 1;
      end
    endcase
    if (!histogram.exists(outcome)) histogram[outcome] = 0;
    histogram[outcome]++;
    if (forbidden) fail_now($sformatf("litmus %s%s iteration %0d: outcome %s is forbidden by RVWMO", litmus,
                                      fence_note(), iteration, outcome));
  endfunction

  // Drive random values on every input while the block is in reset, to show that none is taken
  task automatic drive_junk();
    dispatch <= lsu_dispatch_t'({$urandom, $urandom, $urandom});
    load <= lsu_load_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    store <= lsu_store_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    commit <= lsu_commit_t'($urandom);
    flush <= '{default: lsu_flush_t'($urandom)};
    dc_read_resp <= dc_read_resp_t'({$urandom, $urandom, $urandom});
    dc_write_resp <= dc_write_resp_t'($urandom);
    dc_fill <= dc_line_t'({$urandom, $urandom});
    dc_inval <= dc_line_t'({$urandom, $urandom});
  endtask

  task automatic drive_next();
    dispatch <= core.dispatch_next;
    load <= core.load_next;
    store <= core.store_next;
    commit <= core.commit_next;
    for (int t = 0; t < NumThreads; t++) flush[t] <= core.flush_next[t];
    dc_read_resp <= cache.read_resp_next;
    dc_write_resp <= cache.write_resp_next;
    dc_fill <= cache.fill_now;
    dc_inval <= cache.inval_now;
  endtask

  // Every output of the block is idle while it is in reset
  function automatic void check_reset_outputs();
    if (load_status.valid || load_cpl.valid || late_cpl.valid || store_cpl.valid || slot_req ||
        careful != '0 || write_error != '0 || dc_read_req.valid || dc_write_req.valid || release_out != '0)
      fail_now("an output is active while the block is in reset");
  endfunction

  // Print the transfers of one cycle with +trace
  function automatic void trace_cycle();
    string line;
    line = "";
    if (dispatch.valid)
      for (int i = 0; i < DispatchWidth; i++)
        if (dispatch.slot[i].valid)
          line = {line, $sformatf(" D%0d:%s/%0d/l%0d/s%0d", dispatch.thread, dispatch.slot[i].kind.name(),
                                  dispatch.slot[i].seq, dispatch.slot[i].lq_idx, dispatch.slot[i].sq_idx)};
    if (load.valid) line = {line, $sformatf(" LD%0d:%0d/l%0d/s%0d@%h", load.thread, load.seq, load.lq_idx,
                                            load.sq_idx, load.base + load_offset(load.insn))};
    if (store.valid) line = {line, $sformatf(" ST%0d:%0d/l%0d/s%0d@%h=%h", store.thread, store.seq,
                                             store.lq_idx, store.sq_idx, store.base + store_offset(store.insn),
                                             store.data)};
    if (commit.valid) line = {line, $sformatf(" C%0d:%0dl%0ds", commit.thread, commit.loads, commit.stores)};
    foreach (flush[t])
      if (flush[t].valid) line = {line, $sformatf(" F%0d:%s%0d", t, flush[t].all ? "all/" : "", flush[t].boundary)};
    foreach (release_out[t])
      if (release_out[t] != '0)
        line = {line, $sformatf(" R%0d:%0dl%0ds", t, release_out[t].loads, release_out[t].stores)};
    if (load_status.valid) line = {line, $sformatf(" S%0d:%0d=%s", load_status.thread, load_status.seq,
                                                   load_status.status.name())};
    if (load_cpl.valid) line = {line, $sformatf(" LC%0d:%0d%s%s=%h", load_cpl.thread, load_cpl.seq,
                                                load_cpl.exception ? "!" : "", load_cpl.refetch ? "^" : "",
                                                load_cpl.data)};
    if (late_cpl.valid) line = {line, $sformatf(" LL%0d:%0d%s%s=%h", late_cpl.thread, late_cpl.seq,
                                                late_cpl.exception ? "!" : "", late_cpl.refetch ? "^" : "",
                                                late_cpl.data)};
    if (store_cpl.valid) line = {line, $sformatf(" SC%0d:%0d%s%s", store_cpl.thread, store_cpl.seq,
                                                 store_cpl.exception ? "!" : "", store_cpl.refetch ? "^" : "")};
    if (dc_read_req.valid) line = {line, $sformatf(" RD%0d@%h", dc_read_req.thread, dc_read_req.addr)};
    if (dc_read_resp.valid) line = {line, $sformatf(" RA:%s", dc_read_resp.answer.name())};
    if (dc_write_req.valid) line = {line, $sformatf(" WR%0d@%h/%b=%h", dc_write_req.thread, dc_write_req.word,
                                                    dc_write_req.mask, dc_write_req.data)};
    if (dc_write_resp.valid) line = {line, $sformatf(" WA:%s", dc_write_resp.answer.name())};
    if (dc_fill.valid) line = {line, $sformatf(" FILL@%h", dc_fill.line)};
    if (dc_inval.valid) line = {line, $sformatf(" INV@%h", dc_inval.line)};
    if (slot_req) line = {line, " SLOT"};
    if (careful != '0) line = {line, $sformatf(" CAREFUL%b", careful)};
    if (write_error != '0) line = {line, $sformatf(" WERR%b", write_error)};
    if (line != "") $display("%0d:%s", cycle, line);
  endfunction

  function automatic void copy_events();
    ev_forward_hit = core.ev_forward_hit;
    ev_park_without_miss = core.ev_park_without_miss;
    ev_store_refetch = core.ev_store_refetch;
    ev_load_refetch = core.ev_load_refetch;
    ev_late_refetch = core.ev_late_refetch;
    ev_careful_held = core.ev_careful_held;
    ev_merged_write = core.ev_merged_write;
    ev_write_error = core.ev_write_error;
    ev_write_retry = core.ev_write_retry;
    ev_read_error = core.ev_read_error;
    ev_misaligned_load = core.ev_misaligned_load;
    ev_misaligned_store = core.ev_misaligned_store;
    ev_range_load = core.ev_range_load;
    ev_range_store = core.ev_range_store;
    ev_killed_presented = core.ev_killed_presented;
    ev_flush_commit = core.ev_flush_commit;
    ev_two_flushes = core.ev_two_flushes;
    ev_fence_pass_in_m = core.ev_fence_pass_in_m;
    ev_careful_store_in_m = core.ev_careful_store_in_m;
    ev_careful_load_in_m = core.ev_careful_load_in_m;
    ev_write_before_read = core.ev_write_before_read;
    ev_write_with_read = core.ev_write_with_read;
    ev_write_after_read = core.ev_write_after_read;
    ev_inval_in_m = core.ev_inval_in_m;
    ev_fill_in_w = core.ev_fill_in_w;
    ev_seq_wrap = core.ev_seq_wrap;
    ev_lq_full = core.ev_lq_full;
    ev_sq_full = core.ev_sq_full;
    ev_late = core.ev_late;
    ev_conflict = core.ev_conflict;
    ev_flush_all = core.ev_flush_all;
    ev_flush_dispatch = core.ev_flush_dispatch;
    ev_slot_req = slot_req && rst_n;
    ev_careful = careful != '0;
    ev_situation = '0;
    if (directed != null)
      for (int i = 0; i < NumSituations; i++) ev_situation[i] = directed.now_reached[i];
  endfunction

  // Report the figures of a target measurement and check them against the target
  function automatic void report_targets();
    real cycles;
    cycles = window_cycles == 0 ? 1.0 : real'(window_cycles);
    $display("[lsu_tb] hit and forward data in A+2: %0d hit statuses, %0d loads checked, %0d forwarded",
             core.hit_statuses, ref_model.loads_checked, ref_model.loads_forwarded);
    case (measure)
      "throughput": begin
        $display("[lsu_tb] target throughput: %.3f loads and %.3f stores accepted per cycle over %0d cycles",
                 window_loads / cycles, window_stores / cycles, window_cycles);
        if (window_loads < window_cycles || window_stores < window_cycles)
          fail_now($sformatf("throughput target missed: %0d loads and %0d stores in %0d cycles", window_loads,
                             window_stores, window_cycles));
      end
      "drain": begin
        $display("[lsu_tb] target drain: %.3f writes and %.3f stores released per cycle, %.3f stores accepted per cycle over %0d cycles",
                 window_writes / cycles, window_released / cycles, window_stores / cycles, window_cycles);
        if (window_stores < window_cycles || window_released + SqEntries / 2 < window_cycles)
          fail_now($sformatf("drain target missed: %0d stores accepted and %0d released in %0d cycles",
                             window_stores, window_released, window_cycles));
      end
      "isolation": begin
        $display("[lsu_tb] target isolation: %0d load-port slots of %0d cycles taken by parked loads (one in %.1f), %0d slot requests, %0d conflict answers of thread 1",
                 core.slots_blocked, cycle, core.slots_blocked == 0 ? 0.0 : real'(cycle) / core.slots_blocked,
                 core.slot_requests, core.threads[1].conflicts);
        if (core.slots_blocked * SlotWait > cycle + SlotWait)
          fail_now($sformatf("parked loads took %0d slots in %0d cycles", core.slots_blocked, cycle));
        if (core.threads[1].conflicts != 0) fail_now("a load of thread 1 was answered conflict");
      end
      "progress": begin
        $display("[lsu_tb] target progress: longest wait of a ready parked load %0d cycles (target 40), %0d late completions",
                 core.late_waits_max, core.threads[0].late_completions + core.threads[1].late_completions +
                 core.threads[2].late_completions + core.threads[3].late_completions);
        if (core.late_waits_max > 40) fail_now($sformatf("a ready parked load waited %0d cycles", core.late_waits_max));
      end
      "latency": begin
        if (ref_model.loads_forwarded == 0) fail_now("no load was forwarded, so the test did not test its target");
      end
      "refetch": begin
        $display("[lsu_tb] target progress under refetch: thread 0 committed %0d ops with %0d refetch flushes",
                 core.threads[0].committed_ops, core.threads[0].refetches);
        if (core.threads[0].refetches == 0) fail_now("no refetch happened, so the test did not test its target");
      end
      default: ;
    endcase
  endfunction

  task automatic end_test(string reason);
    $display("[lsu_tb] %s at cycle %0d", reason, cycle);
    $display("[lsu_tb] cache: %s", cache.report());
    foreach (core.threads[t])
      if (core.threads[t].active)
        $display("[lsu_tb] thread %0d: %0d ops committed, %0d refetches, %0d traps, %0d mispredicts, %0d late completions, %0d conflicts",
                 t, core.threads[t].committed_ops, core.threads[t].refetches, core.threads[t].traps,
                 core.threads[t].mispredicts, core.threads[t].late_completions, core.threads[t].conflicts);
    $display("[lsu_tb] reference: %0d loads checked, %0d forwarded, %0d partly forwarded, %0d coherence checks, %0d fence checks, %0d stores performed, %0d merged writes",
             ref_model.loads_checked, ref_model.loads_forwarded, ref_model.loads_partly_forwarded,
             ref_model.coherence_checks, ref_model.fence_checks, ref_model.stores_performed,
             ref_model.merged_writes);
    if (mode == "litmus") begin
      $display("[lsu_tb] litmus %s%s, %0d iterations, outcomes:", litmus, fence_note(), iteration);
      foreach (histogram[outcome]) $display("[lsu_tb]   %-24s %0d", outcome, histogram[outcome]);
    end
    if (resets_wanted != 0) $display("[lsu_tb] %0d resets of the block in traffic", resets_done);
    report_targets();
    if (ref_model.errors == 0 && reason == "done") $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, ref_model.errors + (reason == "done" ? 0 : 1));
    $finish;
  endtask

  // Cycle loop: drive inputs after the clock edge, sample outputs before the next one
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    seed = arg("seed", 1);
    rand_seed(seed);
    void'($urandom(seed));
    mode = arg_string("mode", "random");
    measure = arg_string("measure", "");
    litmus = arg_string("litmus", "mp");
    fences = arg("fences", 0);
    iterations = arg("iterations", 200);
    max_cycles = arg("max_cycles", 200000);
    watchdog = arg("watchdog", 3000);
    window_start = arg("window_start", 300);
    window_end = arg("window_end", 1300);
    resets_wanted = arg("resets", 0);
    tracing = arg("trace", 0);
    reset_gap = arg("reset_gap", 1500);
    cache = new();
    ref_model = new(cache);
    core = new(cache, ref_model);
    core.window_start = window_start;
    core.window_end = window_end;
    if (mode == "directed") directed = new(core, cache, ref_model);
    if (mode == "litmus") begin
      foreach (core.threads[t]) begin
        core.threads[t].active = t < 2;
        core.threads[t].target = 0;
        core.threads[t].pattern = "litmus";
      end
    end
    $display("[lsu_tb] %s: mode %s, seed %0d, max %0d cycles", test_name, mode, seed, max_cycles);
    cycle = 0;
    rst_n = 1'b0;
    reset_at = 0;
    reset_end = ResetCycles;
    resets_done = 0;
    last_progress = 0;
    committed_before = 0;
    finishing = 1'b0;
    iteration = 0;
    drive_junk();
    forever begin
      @(posedge clk);
      #1;

      // Enter or leave reset, asynchronously, just after the edge
      if (rst_n && cycle == reset_at) begin
        rst_n = 1'b0;
        core.reset(cycle);
        $display("[lsu_tb] reset of the block at cycle %0d", cycle);
      end else if (!rst_n && cycle == reset_end) begin
        rst_n = 1'b1;
        first_cycle_dispatch = core.dispatch_next.valid;
      end
      if (!rst_n) drive_junk();
      else drive_next();
      ev_first_cycle_access = rst_n && cycle == reset_end + 1 && first_cycle_dispatch && core.load_next.valid &&
                              resets_done > 0;

      #4;
      core.clear_events();
      if (!rst_n) begin
        check_reset_outputs();
        core.cache_cycle(cycle, '0, '0, 1'b1);
        if (cycle + 1 == reset_end) begin
          if (mode == "litmus" && iteration == 0) begin
            litmus_start();
            iteration = 1;
          end
          if (mode == "directed" && directed.scene == "") directed.start(cycle);
          core.eager = 1'b1;
          core.decide(cycle);
        end
      end else begin
        if (cycle >= window_start && cycle < window_end) begin
          window_cycles++;
          window_loads += load.valid;
          window_stores += store.valid;
          window_writes += dc_write_req.valid;
          foreach (release_out[t]) window_released += release_out[t].stores;
        end
        if (tracing) trace_cycle();
        core.check_outputs(cycle, load_status, load_cpl, late_cpl, store_cpl, release_out, slot_req, careful,
                           write_error);
        core.ordering_events(cycle);
        if (mode == "directed")
          directed.observe(cycle, load, store, commit, flush, load_status, load_cpl, late_cpl, store_cpl, careful,
                           dc_read_req, dc_write_req, dc_write_resp, dc_fill, release_out);
        core.cache_cycle(cycle, dc_read_req, dc_write_req, core.all_done());

        // Next scene of a directed test once every thread is done and drained
        if (mode == "directed" && !directed.finished) begin
          if (core.all_done() && core.drained()) directed.next(cycle);
          directed.plan(cycle);
        end

        // Next iteration of a litmus test once both threads are done and drained
        if (mode == "litmus" && core.all_done() && core.drained()) begin
          litmus_check();
          if (iteration >= iterations) end_test("done");
          iteration++;
          litmus_start();
        end

        // Reset of the block in mid-traffic
        if (resets_done < resets_wanted && cycle >= reset_gap * (resets_done + 1) && rst_n) begin
          resets_done++;
          reset_at = cycle + 1;
          reset_end = cycle + 1 + rand_range(1, 5);
          ev_reset_traffic = 1'b1;
        end else ev_reset_traffic = 1'b0;
        core.decide(cycle);
      end
      copy_events();

      // End of a run, watchdogs
      if (ref_model.errors >= ref_model.max_errors) end_test("stopped after errors");
      if (core.threads[0].committed_ops + core.threads[1].committed_ops + core.threads[2].committed_ops +
          core.threads[3].committed_ops + iteration != committed_before || !rst_n) begin
        committed_before = core.threads[0].committed_ops + core.threads[1].committed_ops +
                           core.threads[2].committed_ops + core.threads[3].committed_ops + iteration;
        last_progress = cycle;
      end
      if (cycle - last_progress > watchdog && !finishing)
        end_test($sformatf("watchdog: no commit for %0d cycles", watchdog));
      scenes_done = 1'b1;
      if (directed != null) scenes_done = directed.finished;
      if (mode != "litmus" && scenes_done && rst_n && core.all_done() && core.drained() && !finishing &&
          resets_done >= resets_wanted) begin
        finishing = 1'b1;
        finish_at = cycle + 20;
      end
      if (finishing && cycle >= finish_at) begin
        core.final_checks(cycle);
        end_test("done");
      end
      if (finishing && !core.drained()) end_test("a store was released or written after the end of the run");
      if (cycle >= max_cycles) end_test($sformatf("watchdog: cycle limit %0d reached", max_cycles));
      cycle++;
    end
  end

  // Cover points of the test plan
  cp_forward_hit: cover property (@(posedge clk) ev_forward_hit);
  cp_park_without_miss: cover property (@(posedge clk) ev_park_without_miss);
  cp_store_refetch: cover property (@(posedge clk) ev_store_refetch);
  cp_load_refetch: cover property (@(posedge clk) ev_load_refetch);
  cp_late_refetch: cover property (@(posedge clk) ev_late_refetch);
  cp_careful: cover property (@(posedge clk) ev_careful);
  cp_careful_held_young_flush: cover property (@(posedge clk) ev_careful_held);
  cp_merged_write: cover property (@(posedge clk) ev_merged_write);
  cp_write_error: cover property (@(posedge clk) ev_write_error);
  cp_write_retry: cover property (@(posedge clk) ev_write_retry);
  cp_read_error: cover property (@(posedge clk) ev_read_error);
  cp_misaligned_load: cover property (@(posedge clk) ev_misaligned_load);
  cp_misaligned_store: cover property (@(posedge clk) ev_misaligned_store);
  cp_range_load: cover property (@(posedge clk) ev_range_load);
  cp_range_store: cover property (@(posedge clk) ev_range_store);
  cp_killed_presented: cover property (@(posedge clk) ev_killed_presented);
  cp_flush_and_commit: cover property (@(posedge clk) ev_flush_commit);
  cp_two_flushes: cover property (@(posedge clk) ev_two_flushes);
  cp_flush_all: cover property (@(posedge clk) ev_flush_all);
  cp_flush_with_dispatch: cover property (@(posedge clk) ev_flush_dispatch);
  cp_fence_pass_in_m: cover property (@(posedge clk) ev_fence_pass_in_m);
  cp_careful_store_in_m: cover property (@(posedge clk) ev_careful_store_in_m);
  cp_careful_load_in_m: cover property (@(posedge clk) ev_careful_load_in_m);
  cp_write_before_read: cover property (@(posedge clk) ev_write_before_read);
  cp_write_with_read: cover property (@(posedge clk) ev_write_with_read);
  cp_write_after_read: cover property (@(posedge clk) ev_write_after_read);
  cp_inval_in_m: cover property (@(posedge clk) ev_inval_in_m);
  cp_fill_in_w: cover property (@(posedge clk) ev_fill_in_w);
  cp_seq_wrap: cover property (@(posedge clk) ev_seq_wrap);
  cp_lq_full: cover property (@(posedge clk) ev_lq_full);
  cp_sq_full: cover property (@(posedge clk) ev_sq_full);
  cp_late_completion: cover property (@(posedge clk) ev_late);
  cp_conflict_status: cover property (@(posedge clk) ev_conflict);
  cp_slot_request: cover property (@(posedge clk) ev_slot_req);
  cp_reset_in_traffic: cover property (@(posedge clk) ev_reset_traffic);
  cp_access_first_cycle: cover property (@(posedge clk) ev_first_cycle_access);

  // Situations of the directed ordering tests
  cp_order_changed_reading: cover property (@(posedge clk) ev_situation[SitChangedReading]);
  cp_order_snoop_in_m: cover property (@(posedge clk) ev_situation[SitSnoopInM]);
  cp_order_snoop_in_w: cover property (@(posedge clk) ev_situation[SitSnoopInW]);
  cp_order_snoop_before_m: cover property (@(posedge clk) ev_situation[SitSnoopBeforeM]);
  cp_order_fill_in_request: cover property (@(posedge clk) ev_situation[SitFillInRequest]);
  cp_order_fill_in_answer: cover property (@(posedge clk) ev_situation[SitFillInAnswer]);
  cp_order_double_refetch: cover property (@(posedge clk) ev_situation[SitDoubleRefetch]);
  cp_order_refetch_after_careful: cover property (@(posedge clk) ev_situation[SitRefetchAfterCareful]);
  cp_order_fence_answer_in_m: cover property (@(posedge clk) ev_situation[SitFenceAnswerInM]);
  cp_order_fence_pass_in_m: cover property (@(posedge clk) ev_situation[SitFencePassInM]);
  cp_order_careful_load_in_m: cover property (@(posedge clk) ev_situation[SitCarefulLoadInM]);
  cp_order_store_before_load: cover property (@(posedge clk) ev_situation[SitStoreBeforeLoad]);
  cp_order_store_with_load: cover property (@(posedge clk) ev_situation[SitStoreWithLoad]);
  cp_order_store_after_load: cover property (@(posedge clk) ev_situation[SitStoreAfterLoad]);
  cp_order_careful_park: cover property (@(posedge clk) ev_situation[SitCarefulPark]);
  cp_order_mispredict_after_flush: cover property (@(posedge clk) ev_situation[SitMispredictAfterFlush]);
  cp_order_mispredict_before_flush: cover property (@(posedge clk) ev_situation[SitMispredictBeforeFlush]);
endmodule
