// Core model: programs, dispatch, presentation, commit and flushes of every thread

class tb_thread;
  int unsigned id;
  tb_op        prog[$];
  int unsigned head;
  int unsigned next;
  int unsigned target;
  seq_t        seq_next;
  lq_idx_t     lq_next;
  sq_idx_t     sq_next;
  int unsigned lq_used;
  int unsigned sq_used;
  int unsigned store_serial;
  tb_op        last_fence;
  string       pattern;
  int unsigned start_cycle;
  bit          active;
  bit          flushed_now;
  int unsigned commit_loads[int unsigned];
  bit          young_flushed;

  // Careful mode that the thread must show, after a refetch report
  tb_op        careful_op;
  int unsigned careful_from;
  tb_op        careful_after;
  bit          careful_was;
  bit          reported[int unsigned];
  bit          young_flush_pending;

  // Flushes placed by a directed scene
  bit          hold_refetch_flush;
  int unsigned mispredict_at;
  int unsigned mispredict_first;

  // Figures
  int unsigned committed_ops, refetches, traps, mispredicts, late_completions, conflicts;
  int unsigned last_late_exec;

  function new(int unsigned id);
    this.id = id;
    seq_next = seq_t'(rand_below(512));
    lq_next = '0;
    sq_next = '0;
    last_late_exec = 0;
    mispredict_at = Never;
  endfunction

  function bit done();
    return head >= target;
  endfunction
endclass

class tb_core;
  tb_cache     cache;
  tb_ref       ref_model;
  tb_thread    threads[NumThreads];

  // Settings
  int unsigned load_pct, fence_pct, hot_pct, delay_max, long_pct, long_min, long_max;
  int unsigned mispredict_permille, flush_all_pct, dispatch_pct, load_port_pct, store_port_pct;
  int unsigned dispatch_flush_pct, dispatch_min, commit_cut_pct, commit_pct, misalign_pct, range_pct, young_flush_pct, oldest_first_pct, seq_gap;
  string       only;

  // Loads and stores presented in each cycle, and the cache reads of the last cycles
  tb_op        load_at[int unsigned];
  tb_op        store_at[int unsigned];
  dc_read_req_t read_req[int unsigned];
  cache_answer_e read_answer[int unsigned];
  dc_write_req_t write_req[int unsigned];
  bit          slot_at[int unsigned];
  int unsigned last_slot_req;

  // Directed scenes place the held ops, the commits and the flushes
  bit          directed;

  // Dispatch and present at once, for an access in the first cycle after a reset
  bit          eager;
  bit          eager_load;

  // Inputs of the next cycle
  lsu_dispatch_t  dispatch_next;
  lsu_load_req_t  load_next;
  lsu_store_req_t store_next;
  lsu_commit_t    commit_next;
  lsu_flush_t     flush_next[NumThreads];

  // Figures of the targets
  int unsigned loads_presented, stores_presented, hit_statuses, late_waits_max, slot_requests;
  int unsigned slots_blocked, cycles_counted, writes_sent, stores_released, conflict_without_answer;
  int unsigned window_start, window_end, window_loads, window_stores, window_writes, window_released;
  int unsigned hit_latency_bad;
  int unsigned drain_idle;
  bit          check_drain;
  bit          check_status;
  bit          check_round_robin;
  int unsigned writes_passed[NumThreads];

  // Events of this cycle for the cover points
  bit ev_forward_hit, ev_park_without_miss, ev_store_refetch, ev_load_refetch, ev_late_refetch;
  bit ev_careful_held, ev_merged_write, ev_write_error, ev_write_retry, ev_read_error;
  bit ev_misaligned_load, ev_misaligned_store, ev_range_load, ev_range_store, ev_killed_presented;
  bit ev_flush_commit, ev_two_flushes, ev_fence_pass_in_m, ev_careful_store_in_m, ev_careful_load_in_m;
  bit ev_write_before_read, ev_write_with_read, ev_write_after_read, ev_inval_in_m, ev_fill_in_w;
  bit ev_flush_dispatch;
  bit ev_seq_wrap, ev_lq_full, ev_sq_full, ev_late, ev_conflict, ev_flush_all, ev_partial_forward;

  // Reads of loads that completed in this cycle, for the write-after-read event
  line_addr_t  read_lines_now[$];
  int unsigned read_threads_now[$];

  function new(tb_cache cache, tb_ref ref_model);
    string pattern;
    int unsigned mask;
    this.cache = cache;
    this.ref_model = ref_model;
    load_pct = arg("load_pct", 50);
    fence_pct = arg("fence_pct", 5);
    hot_pct = arg("hot_pct", 60);
    delay_max = arg("delay_max", 6);
    long_pct = arg("long_pct", 5);
    long_min = arg("long_min", 20);
    long_max = arg("long_max", 40);
    mispredict_permille = arg("mispredict_permille", 5);
    flush_all_pct = arg("flush_all_pct", 10);
    dispatch_pct = arg("dispatch_pct", 80);
    load_port_pct = arg("load_port_pct", 90);
    store_port_pct = arg("store_port_pct", 90);
    commit_pct = arg("commit_pct", 90);
    commit_cut_pct = arg("commit_cut_pct", 10);
    dispatch_min = arg("dispatch_min", 1);
    check_drain = arg("check_drain", 1);
    check_round_robin = arg("check_round_robin", 0);
    check_status = arg("check_status", 1);
    dispatch_flush_pct = arg("dispatch_flush_pct", 1);
    misalign_pct = arg("misalign_pct", 0);
    range_pct = arg("range_pct", 0);
    young_flush_pct = arg("young_flush_pct", 0);
    oldest_first_pct = arg("oldest_first_pct", 30);
    seq_gap = arg("seq_gap", 3);
    only = arg_string("only", "");
    mask = arg("threads", 4'b1111);
    pattern = arg_string("pattern", "mix");
    foreach (threads[t]) begin
      threads[t] = new(t);
      threads[t].active = mask[t];
      threads[t].target = threads[t].active ? arg($sformatf("ops%0d", t), arg("ops", 400)) : 0;
      threads[t].pattern = arg_string($sformatf("pattern%0d", t), pattern);
    end
    last_slot_req = Never;
  endfunction

  // Pick an access kind, restricted by +only when given
  function access_e pick_kind();
    access_e kind;
    if (only != "") begin
      for (int k = 0; k < NumKinds; k++) if (kind_name(access_e'(k)) == only) return access_e'(k);
      if (only == "load") return access_e'(rand_below(9));
      if (only == "store") return access_e'(9 + rand_below(6));
      $fatal(1, "unknown kind %s in +only", only);
    end
    if (chance(fence_pct)) return KindFence;
    if (chance(load_pct)) return access_e'(rand_below(9));
    return access_e'(9 + rand_below(6));
  endfunction

  // Fill in an op of kind at addr with its instruction, base and data
  function void shape(tb_thread thread, tb_op op, access_e kind, paddr_t addr, int unsigned delay,
                     logic [7:0] upper = '0);
    logic [11:0] imm;
    op.kind = kind;
    op.mem_kind = kind == KindFence ? MemFence : kind_is_load(kind) ? MemLoad : MemStore;
    op.size = kind_size(kind);
    op.delay = delay;
    if (kind == KindFence) return;
    op.addr = addr;
    op.full_addr = {upper, addr};
    op.mask = lane_mask(addr, op.size);
    imm = chance(20) ? 12'(rand_below(4096)) : 12'(rand_below(128) - 64);
    op.base = op.full_addr - xlen_t'({{52{imm[11]}}, imm});
    op.insn = encode(kind, imm, 5'(1 + rand_below(31)), 5'(rand_below(32)));
    if (op.is_load()) begin
      op.dst_class = (kind == KindFlw || kind == KindFld) ? RegFp : RegInt;
      op.dst = preg_t'(rand_below(256));
    end else begin
      op.dst_class = RegNone;
      op.store_serial = thread.store_serial++;
      op.data = xlen_t'(rand64());
      // Make each byte unique in its lane among the last 256 stores of the thread
      for (int i = 0; i < WordBytes; i++)
        op.data[8*i+:8] = 8'(op.store_serial * 13 + (int'(addr[WordOffsetW-1:0]) + i) * 41 + thread.id * 97);
    end
  endfunction

  function int unsigned pick_delay();
    if (chance(long_pct)) return rand_range(long_min, long_max);
    return rand_range(0, delay_max);
  endfunction

  // Generate op index of a thread from its pattern
  function tb_op generate_op(tb_thread thread, int unsigned index);
    tb_op op;
    access_e kind;
    paddr_t addr;
    paddr_t hot;
    logic [7:0] upper;
    op = new(thread.id, index);
    hot = cache.hot_base;
    case (thread.pattern)
      "careful_store": begin
        if (index % 2 == 0) shape(thread, op, KindSd, hot, rand_range(long_min, long_max));
        else shape(thread, op, KindLd, hot, 0);
      end
      "reads_twice": begin
        if (index % 2 == 0) shape(thread, op, KindLd, hot + paddr_t'(8 * (index / 2 % 2)),
                                  rand_range(4, long_max));
        else shape(thread, op, KindLd, hot + paddr_t'(8 * (index / 2 % 2)), 0);
      end
      "writer": begin
        if (chance(80)) shape(thread, op, KindSd, hot + paddr_t'(8 * rand_below(2)), rand_range(0, 3));
        else shape(thread, op, KindLd, cache.pick_addr(Size8, hot_pct), rand_range(0, 3));
      end
      "fence_mix": begin
        case (index % 3)
          0: shape(thread, op, KindSd, cache.pick_addr(Size8, hot_pct), pick_delay());
          1: shape(thread, op, KindFence, '0, 0);
          default: shape(thread, op, access_e'(rand_below(9)), cache.pick_addr(Size8, hot_pct), pick_delay());
        endcase
      end
      "partial": begin
        if (index % 2 == 0) shape(thread, op, KindSb, hot + paddr_t'(rand_below(8)), rand_range(0, 3));
        else shape(thread, op, KindLd, hot, rand_range(0, 3));
      end
      "stream": begin
        if (index % 2 == 0) shape(thread, op, KindLd, hot + paddr_t'(8 * (index / 2 % 16)), 0);
        else shape(thread, op, KindSd, cache.spread_base + paddr_t'(8 * (index / 2 % 128)), 0);
      end
      "seq_sd": shape(thread, op, KindSd, cache.spread_base + paddr_t'(8 * (index % 128)), 0);
      "subword": shape(thread, op, KindSb, cache.spread_base + paddr_t'(index % 8), 0);
      "miss_loads": begin
        shape(thread, op, KindLd, cache.spread_base + paddr_t'(index % 256 * LineBytes), rand_range(0, 2));
      end
      "hit_loads": shape(thread, op, KindLd, hot + paddr_t'(8 * (index % 4)), 0);
      "forward": begin
        if (index % 2 == 0) shape(thread, op, KindSd, hot + paddr_t'(8 * (index / 2 % 4)), 0);
        else begin
          kind = access_e'(rand_below(9));
          shape(thread, op, kind, hot + paddr_t'(8 * (index / 2 % 4) + rand_below(8)) &
                ~paddr_t'((1 << kind_size(kind)) - 1), rand_range(0, 2));
        end
      end
      default: begin
        kind = pick_kind();
        addr = cache.pick_addr(kind_size(kind), hot_pct);
        if (kind != KindFence && kind_size(kind) != Size1 && chance(misalign_pct))
          addr = addr | paddr_t'(1 + rand_below((1 << kind_size(kind)) - 1));
        upper = '0;
        if (kind != KindFence && chance(range_pct)) begin
          case (rand_below(4))
            0: addr = DefaultMemBase - paddr_t'(8 * (1 + rand_below(4)));
            1: addr = DefaultMemLimit + paddr_t'(8 * rand_below(4));
            2: upper = 8'(1 + rand_below(255));
            default: addr = paddr_t'(8 * rand_below(64));
          endcase
        end
        shape(thread, op, kind, addr, pick_delay(), upper);
      end
    endcase
    return op;
  endfunction

  function tb_op get_op(tb_thread thread, int unsigned index);
    while (thread.prog.size() <= index) thread.prog.push_back(generate_op(thread, thread.prog.size()));
    return thread.prog[index];
  endfunction

  // Stores of a thread older than index and not yet performed
  function void collect_older_stores(tb_thread thread, tb_op fence);
    fence.older_stores.delete();
    for (int i = int'(fence.index) - 1; i >= 0; i--) begin
      if (thread.prog[i].released) break;
      if (thread.prog[i].is_store() && !thread.prog[i].trapped && !thread.prog[i].performed)
        fence.older_stores.push_back(thread.prog[i]);
    end
  endfunction

  function void find_last_fence(tb_thread thread);
    thread.last_fence = null;
    for (int i = int'(thread.next) - 1; i >= 0; i--) begin
      if (thread.prog[i].released) break;
      if (thread.prog[i].is_fence() && !thread.prog[i].trapped) begin
        thread.last_fence = thread.prog[i];
        break;
      end
    end
  endfunction

  // Kill ops from index first on; keep their content for a run again, or drop it for another path
  function void kill_from(tb_thread thread, int unsigned first, bit regenerate, int unsigned now);
    tb_op op;
    for (int unsigned i = first; i < thread.next; i++) begin
      op = thread.prog[i];
      op.killed = 1'b1;
      op.kill_cycle = now + 1;
      if (op.is_load()) thread.lq_used--;
      else thread.sq_used--;
      if (op == thread.careful_after && !op.completed) thread.careful_after = null;
    end
    if (first < thread.next) begin
      thread.lq_next = thread.prog[first].lq_idx;
      thread.sq_next = thread.prog[first].sq_idx;
    end
    if (regenerate) begin
      while (thread.prog.size() > first) void'(thread.prog.pop_back());
    end else begin
      for (int unsigned i = first; i < thread.next; i++) thread.prog[i] = clone_op(thread.prog[i]);
    end
    thread.next = first;
    find_last_fence(thread);
  endfunction

  // Flush of thread from op first on, with the boundary just above the op before it
  function void flush(tb_thread thread, int unsigned first, bit all, bit regenerate, int unsigned now);
    seq_t boundary;
    int unsigned gap;
    if (first < thread.next) begin
      boundary = thread.prog[first].seq;
      if (first > 0 && thread.prog[first - 1].dispatched) begin
        gap = seq_t'(thread.prog[first].seq - thread.prog[first - 1].seq);
        if (gap > 1) boundary = boundary - seq_t'(rand_below(gap));
      end
    end else boundary = thread.seq_next;
    flush_next[thread.id] = '{valid: 1'b1, all: all, boundary: boundary};
    if (first < thread.next) thread.seq_next = boundary;
    kill_from(thread, first, regenerate, now);
    thread.flushed_now = 1'b1;
    if (all) ev_flush_all = 1'b1;
  endfunction

  // Decide the flushes of the next cycle
  function void decide_flushes(int unsigned now);
    tb_op op;
    int unsigned first;
    int unsigned count;
    count = 0;
    foreach (flush_next[t]) flush_next[t] = '0;
    foreach (threads[t]) begin
      threads[t].flushed_now = 1'b0;
      if (!threads[t].active || threads[t].head >= threads[t].next) continue;
      op = threads[t].prog[threads[t].head];
      if (op.completed && op.exception) begin
        // Trap: kill everything uncommitted, then go on after the faulting op
        flush(threads[t], threads[t].head, chance(50), 1'b0, now);
        threads[t].prog[threads[t].head].trapped = 1'b1;
        threads[t].head++;
        threads[t].next = threads[t].head;
        threads[t].traps++;
        count++;
      end else if (threads[t].mispredict_at == now + 1) begin
        flush(threads[t], threads[t].mispredict_first, 1'b0, 1'b0, now);
        threads[t].mispredict_at = Never;
        threads[t].mispredicts++;
        count++;
      end else if (op.completed && op.refetch && !threads[t].hold_refetch_flush) begin
        flush(threads[t], threads[t].head, chance(flush_all_pct), 1'b0, now);
        threads[t].refetches++;
        count++;
      end else if (threads[t].young_flush_pending && threads[t].careful_op != null &&
                   !threads[t].careful_op.killed) begin
        // Mispredict younger than the op reported for refetch, before its refetch flush
        flush(threads[t], threads[t].careful_op.index + 1, 1'b0, 1'b1, now);
        threads[t].young_flush_pending = 1'b0;
        threads[t].young_flushed = 1'b1;
        threads[t].mispredicts++;
        count++;
      end else if (chance_permille(mispredict_permille)) begin
        if (chance(flush_all_pct)) first = threads[t].head;
        else first = rand_range(threads[t].head, threads[t].next);
        flush(threads[t], first, first == threads[t].head && chance(50), threads[t].pattern != "litmus" && threads[t].pattern != "directed", now);
        threads[t].mispredicts++;
        count++;
      end
    end
    if (count > 1) ev_two_flushes = 1'b1;
  endfunction

  // Decide the commit of the next cycle: one thread, a completed prefix of its ops
  function void decide_commit(int unsigned now);
    int unsigned start;
    int unsigned t;
    int unsigned loads, stores;
    tb_thread thread;
    tb_op op;
    commit_next = '0;
    if (!chance(commit_pct)) return;
    start = rand_below(NumThreads);
    if (directed) begin
      // Serve first the thread whose commit a scene placed in the next cycle
      foreach (threads[u])
        for (int unsigned i = threads[u].head; i < threads[u].next; i++)
          if (threads[u].prog[i].commit_at == now + 1) start = u;
    end
    for (int n = 0; n < NumThreads; n++) begin
      t = (start + n) % NumThreads;
      thread = threads[t];
      if (!thread.active || thread.head >= thread.next) continue;
      loads = 0;
      stores = 0;
      while (thread.head < thread.next) begin
        op = thread.prog[thread.head];
        if (!op.completed || op.exception || op.refetch || op.killed || op.commit_at > now + 1) break;
        if (op.is_load() && loads == CommitWidth) break;
        if (!op.is_load() && stores == CommitWidth) break;
        if ((loads + stores) > 0 && chance(commit_cut_pct)) break;
        op.committed = 1'b1;
        op.commit_cycle = now + 1;
        if (op.is_load()) begin
          loads++;
          ref_model.commit_load(op, now + 1);
        end else begin
          stores++;
          ref_model.commit_store(op);
        end
        thread.committed_ops++;
        thread.head++;
      end
      if (loads + stores == 0) continue;
      commit_next = '{valid: 1'b1, thread: thread_t'(t), loads: commit_count_t'(loads),
                      stores: commit_count_t'(stores)};
      thread.commit_loads[now + 1] = loads;
      if (thread.flushed_now) ev_flush_commit = 1'b1;
      break;
    end
  endfunction

  // Decide the dispatch of the next cycle: one thread, up to four ops while it holds credits
  function void decide_dispatch(int unsigned now);
    int unsigned start;
    int unsigned t;
    int unsigned width;
    int unsigned count;
    tb_thread thread;
    tb_op op;
    dispatch_next = '0;
    if (!eager && !chance(dispatch_pct)) return;
    start = rand_below(NumThreads);
    for (int n = 0; n < NumThreads; n++) begin
      t = (start + n) % NumThreads;
      thread = threads[t];
      if (!thread.active || thread.flushed_now || thread.next >= thread.target || now + 1 < thread.start_cycle)
        continue;
      if (thread.lq_used == LqEntries) ev_lq_full = 1'b1;
      if (thread.sq_used == SqEntries) ev_sq_full = 1'b1;
      width = rand_range(dispatch_min, DispatchWidth);
      count = 0;
      while (count < width && thread.next < thread.target) begin
        op = get_op(thread, thread.next);
        if (op.is_load() && thread.lq_used == LqEntries) break;
        if (!op.is_load() && thread.sq_used == SqEntries) break;
        op.seq = thread.seq_next;
        thread.seq_next = thread.seq_next + 1 + seq_t'(rand_below(seq_gap));
        if (thread.seq_next < op.seq) ev_seq_wrap = 1'b1;
        op.lq_idx = thread.lq_next;
        op.sq_idx = thread.sq_next;
        op.rob_idx = rob_idx_t'(rand_below(256));
        if (op.is_load()) begin
          thread.lq_next++;
          thread.lq_used++;
        end else begin
          thread.sq_next++;
          thread.sq_used++;
        end
        op.dispatched = 1'b1;
        op.dispatch_cycle = now + 1;
        op.ready_cycle = eager ? now + 2 : now + 2 + op.delay;
        op.prev_fence = thread.last_fence;
        if (op.is_fence()) begin
          op.completed = 1'b1;
          op.complete_cycle = now + 1;
          collect_older_stores(thread, op);
          thread.last_fence = op;
        end
        if (!op.is_fence() && thread.careful_op != null && thread.careful_op.killed &&
            thread.careful_after == null)
          thread.careful_after = op;
        dispatch_next.slot[count] = '{valid: 1'b1, kind: op.mem_kind, seq: op.seq, lq_idx: op.lq_idx,
                                      sq_idx: op.sq_idx};
        thread.next++;
        count++;
      end
      if (count == 0) continue;
      dispatch_next.valid = 1'b1;
      dispatch_next.thread = thread_t'(t);
      break;
    end
  endfunction

  // Op that a directed scene placed on the load or the store port in cycle when
  function tb_op placed_op(bit load, int unsigned when);
    foreach (threads[t])
      for (int unsigned i = threads[t].head; i < threads[t].next; i++)
        if (threads[t].prog[i].present_at == when && threads[t].prog[i].is_load() == load) return threads[t].prog[i];
    return null;
  endfunction

  function void present_load(tb_op op, int unsigned now);
    op.in_port = 1'b1;
    op.presentations++;
    op.present_cycle = now + 1;
    load_at[now + 1] = op;
    loads_presented++;
    load_next = '{valid: 1'b1, thread: thread_t'(op.thread), seq: op.seq, rob_idx: op.rob_idx,
                  lq_idx: op.lq_idx, sq_idx: op.sq_idx, dst_class: op.dst_class, dst: op.dst,
                  insn: op.insn, base: op.base};
  endfunction

  function void present_store(tb_op op, int unsigned now);
    op.presentations++;
    op.present_cycle = now + 1;
    store_at[now + 1] = op;
    stores_presented++;
    store_next = '{valid: 1'b1, thread: thread_t'(op.thread), seq: op.seq, rob_idx: op.rob_idx,
                   lq_idx: op.lq_idx, sq_idx: op.sq_idx, insn: op.insn, base: op.base, data: op.data};
  endfunction

  // Decide the load and the store presented in the next cycle
  function void decide_ports(int unsigned now);
    tb_op candidates[$];
    tb_op op;
    tb_op placed;
    bit blocked;
    load_next = '0;
    store_next = '0;
    blocked = slot_at.exists(now - 1) && slot_at[now - 1];
    foreach (threads[t]) begin
      for (int unsigned i = threads[t].head; i < threads[t].next; i++) begin
        op = threads[t].prog[i];
        if (op.is_load() && !op.in_port && !op.parked && !op.completed && op.ready_cycle <= now + 1 &&
            !(directed && (op.hold || op.present_at != Never)))
          candidates.push_back(op);
      end
    end
    placed = directed ? placed_op(1'b1, now + 1) : null;
    if (placed != null) begin
      if (blocked || placed.in_port || placed.parked || placed.completed || placed.ready_cycle > now + 1)
        ref_model.error(now, $sformatf("the scene cannot present load %s in cycle %0d", placed.name(), now + 1));
      else present_load(placed, now);
    end else begin
      if (candidates.size() > 0 && blocked) slots_blocked++;
      if (candidates.size() > 0 && !blocked && (eager_load || chance(load_port_pct)))
        present_load(eager_load || chance(oldest_first_pct) ? candidates[0] : candidates[rand_below(candidates.size())],
                     now);
    end
    candidates.delete();
    foreach (threads[t]) begin
      for (int unsigned i = threads[t].head; i < threads[t].next; i++) begin
        op = threads[t].prog[i];
        if (op.is_store() && op.presentations == 0 && op.ready_cycle <= now + 1 &&
            !(directed && (op.hold || op.present_at != Never)))
          candidates.push_back(op);
      end
    end
    placed = directed ? placed_op(1'b0, now + 1) : null;
    if (placed != null) begin
      if (!placed.is_store() || placed.presentations != 0 || placed.ready_cycle > now + 1)
        ref_model.error(now, $sformatf("the scene cannot present store %s in cycle %0d", placed.name(), now + 1));
      else present_store(placed, now);
    end else if (candidates.size() > 0 && chance(store_port_pct)) begin
      present_store(chance(oldest_first_pct) ? candidates[0] : candidates[rand_below(candidates.size())], now);
    end
  endfunction

  // Find the parked load of a late completion
  function tb_op find_parked(int unsigned thread, seq_t seq);
    for (int unsigned i = threads[thread].head; i < threads[thread].next; i++)
      if (threads[thread].prog[i].is_load() && threads[thread].prog[i].seq == seq && threads[thread].prog[i].parked)
        return threads[thread].prog[i];
    return null;
  endfunction

  // Take a load completion of a live op into the op and the reference
  function void load_completion(tb_op op, lsu_cpl_t cpl, int unsigned now, bit late);
    bit read_error;
    read_error = read_req.exists(now - 1) && read_req[now - 1].valid &&
                 read_req[now - 1].thread == thread_t'(op.thread) &&
                 read_req[now - 1].addr[PaddrW-1:WordOffsetW] == op.word() && read_answer[now - 1] == CacheError;
    ref_model.expect_load(op, threads[op.thread].prog, cpl, now, read_error);
    op.late = late;
    op.parked = 1'b0;
    if (cpl.refetch) refetch_report(op, now);
    if (op.forwarded && op.value_ok) ev_forward_hit = 1'b1;
    if (cpl.exception && cpl.cause == CauseLoadAccess && read_error) ev_read_error = 1'b1;
    if (cpl.exception && cpl.cause == CauseLoadMisaligned) ev_misaligned_load = 1'b1;
    if (cpl.exception && cpl.cause == CauseLoadAccess && !read_error) ev_range_load = 1'b1;
    if (!cpl.exception) begin
      read_lines_now.push_back(op.line());
      read_threads_now.push_back(op.thread);
      for (int d = 0; d <= 1; d++) begin
        if (write_req.exists(now - 1 - d) && write_req[now - 1 - d].valid &&
            write_req[now - 1 - d].thread != thread_t'(op.thread) &&
            write_req[now - 1 - d].word[WordAddrW-1:LineOffsetW-WordOffsetW] == op.line()) begin
          if (d == 0) ev_write_with_read = 1'b1;
          else ev_write_before_read = 1'b1;
        end
      end
    end
  endfunction

  // Record the oldest op reported for refetch; a report while the mode is ending starts it again
  function void refetch_report(tb_op op, int unsigned now);
    tb_thread thread;
    thread = threads[op.thread];
    if (thread.careful_op == null || thread.careful_op.killed || op.index < thread.careful_op.index) begin
      if (thread.careful_op == null || thread.careful_op.killed) thread.careful_from = now + 1;
      thread.careful_op = op;
      thread.careful_after = null;
    end
    thread.reported[now] = 1'b1;
    if (op.is_store() && chance(young_flush_pct)) thread.young_flush_pending = 1'b1;
  endfunction

  // Status the outcome table gives a port load whose M is cycle read_cycle, with its reason
  function load_status_e expected_status(tb_op op, int unsigned read_cycle, output string reason);
    string part;
    tb_thread thread;
    tb_op older;
    tb_op source;
    cause_t cause;
    thread = threads[op.thread];
    reason = "";
    if (ref_model.access_fault(op, cause)) begin
      reason = "the access faults";
      return LoadHit;
    end
    if (op.prev_fence != null && !ref_model.fence_passed_at(op.prev_fence, read_cycle)) begin
      reason = $sformatf("older fence %s has not passed", op.prev_fence.name());
      return LoadMiss;
    end
    source = null;
    for (int i = int'(op.index) - 1; i >= 0 && thread.careful_was; i--) begin
      older = thread.prog[i];
      if (older.trapped) continue;
      if (older.committed && older.commit_cycle < read_cycle) break;
      if (thread.careful_was && older.is_store() && !(older.presentations > 0 && older.present_cycle < read_cycle)) begin
        reason = $sformatf("careful, older store %s not presented", older.name());
        return LoadMiss;
      end
      if (thread.careful_was && older.is_load() && !(older.completed && older.complete_cycle < read_cycle)) begin
        reason = $sformatf("careful, older load %s not completed", older.name());
        return LoadMiss;
      end
    end
    for (int i = int'(op.index) - 1; i >= 0; i--) begin
      older = thread.prog[i];
      if (older.released) break;
      if (!older.is_store() || older.trapped || older.word() != op.word() || (older.mask & op.mask) == '0) continue;
      if (!(older.presentations > 0 && older.present_cycle < read_cycle) || ref_model.access_fault(older, cause))
        continue;
      if (older.performed && older.perform_cycle + 1 < read_cycle) continue;
      source = older;
      break;
    end
    if (source != null) begin
      part = (source.mask & op.mask) == op.mask ? "every byte" : "a part";
      reason = $sformatf("youngest overlapping older store %s covers %s of it", source.name(), part);
      if (op.prev_fence != null && !op.prev_fence.released)
        reason = {reason, $sformatf(", older fence passed at the end of %0d", ref_model.fence_pass_end(op.prev_fence))};
      return (source.mask & op.mask) == op.mask ? LoadHit : LoadMiss;
    end
    if (!(read_req.exists(read_cycle) && read_req[read_cycle].valid &&
          read_req[read_cycle].thread == thread_t'(op.thread) && read_req[read_cycle].addr == op.addr)) begin
      reason = "no cache read in its M";
      return LoadHit;
    end
    reason = $sformatf("cache answer %s", read_answer[read_cycle].name());
    if (op.prev_fence != null && !op.prev_fence.released)
      reason = {reason, $sformatf(", older fence passed at the end of %0d", ref_model.fence_pass_end(op.prev_fence))};
    case (read_answer[read_cycle])
      CacheDone, CacheError: return LoadHit;
      CacheMiss, CacheBusy: return LoadMiss;
      default: return LoadConflict;
    endcase
  endfunction

  // Check the outputs of this cycle against the ops and the reference
  function void check_outputs(int unsigned now, lsu_status_t status, lsu_cpl_t load_cpl, lsu_cpl_t late_cpl,
                              lsu_cpl_t store_cpl, lsu_release_t [NumThreads-1:0] releases, logic slot_req,
                              thread_mask_t careful, thread_mask_t write_error);
    tb_op op;
    cause_t cause;
    bit fault;
    bit hit_cpl_expected;

    // Load status in A+2 for every load presented, killed or not
    hit_cpl_expected = 1'b0;
    op = load_at.exists(now - 2) ? load_at[now - 2] : null;
    if (op != null) begin
      load_at.delete(now - 2);
      op.in_port = 1'b0;
      if (op.killed && op.kill_cycle == op.present_cycle) ev_killed_presented = 1'b1;
      if (!status.valid || status.thread != thread_t'(op.thread) || status.seq != op.seq) begin
        ref_model.error(now, $sformatf("load %s presented in cycle %0d: status valid %0d thread %0d seq %0d",
                                       op.name(), now - 2, status.valid, status.thread, status.seq));
      end else begin
        if (check_status && !op.killed) begin
          string reason;
          load_status_e expected;
          expected = expected_status(op, now - 1, reason);
          if (status.status != expected || reason == "no cache read in its M")
            ref_model.error(now, $sformatf("load %s presented in cycle %0d: status %s, expected %s (%s)", op.name(),
                                           now - 2, status.status.name(), expected.name(), reason));
        end
        case (status.status)
          LoadHit: begin
            hit_statuses++;
            if (!op.killed) begin
              hit_cpl_expected = 1'b1;
              if (!load_cpl.valid || load_cpl.thread != status.thread || load_cpl.seq != status.seq)
                ref_model.error(now, $sformatf("load %s has status hit without its completion", op.name()));
              else load_completion(op, load_cpl, now, 1'b0);
            end
          end
          LoadMiss: begin
            if (!op.killed) op.parked = 1'b1;
            if (read_req.exists(now - 1) && read_req[now - 1].valid && read_answer[now - 1] == CacheDone &&
                read_req[now - 1].thread == thread_t'(op.thread) && read_req[now - 1].addr == op.addr)
              ev_park_without_miss = 1'b1;
          end
          LoadConflict: begin
            threads[op.thread].conflicts++;
            ev_conflict = 1'b1;
            if (!op.killed && !(read_req.exists(now - 1) && read_req[now - 1].valid && read_answer[now - 1] == CacheConflict &&
                  read_req[now - 1].thread == thread_t'(op.thread) && read_req[now - 1].addr == op.addr)) begin
              conflict_without_answer++;
              ref_model.error(now, $sformatf("load %s answered conflict without a cache conflict answer",
                                             op.name()));
            end
            op.ready_cycle = now + 1 + rand_range(0, 3);
          end
          default: ref_model.error(now, $sformatf("load %s has status %0d", op.name(), status.status));
        endcase
      end
      if (!op.killed && ref_model.access_fault(op, cause) && read_req.exists(now - 1) &&
          read_req[now - 1].valid && read_req[now - 1].thread == thread_t'(op.thread) &&
          read_req[now - 1].addr == op.addr)
        ref_model.error(now, $sformatf("faulting load %s reads the cache", op.name()));
    end else if (status.valid) begin
      ref_model.error(now, $sformatf("load status for thread %0d seq %0d, no load was presented in cycle %0d",
                                     status.thread, status.seq, now - 2));
    end
    if (load_cpl.valid && !hit_cpl_expected)
      ref_model.error(now, $sformatf("load completion thread %0d seq %0d without a hit status of a live load",
                                     load_cpl.thread, load_cpl.seq));

    // Late completion of a parked load
    if (late_cpl.valid) begin
      op = find_parked(late_cpl.thread, late_cpl.seq);
      if (op == null) begin
        ref_model.error(now, $sformatf("late completion thread %0d seq %0d matches no live parked load",
                                       late_cpl.thread, late_cpl.seq));
      end else begin
        load_completion(op, late_cpl, now, 1'b1);
        threads[op.thread].late_completions++;
        ev_late = 1'b1;
        if (late_cpl.refetch) ev_late_refetch = 1'b1;
        measure_late(op, now);
      end
    end
    if (load_cpl.valid && load_cpl.refetch && hit_cpl_expected) ev_load_refetch = 1'b1;

    // Store completion in A+2, never for a killed store
    op = store_at.exists(now - 2) ? store_at[now - 2] : null;
    if (op != null) store_at.delete(now - 2);
    if (op != null && !op.killed) begin
      if (!store_cpl.valid || store_cpl.thread != thread_t'(op.thread) || store_cpl.seq != op.seq) begin
        ref_model.error(now, $sformatf("store %s presented in cycle %0d: completion valid %0d thread %0d seq %0d",
                                       op.name(), now - 2, store_cpl.valid, store_cpl.thread, store_cpl.seq));
      end else begin
        fault = ref_model.access_fault(op, cause);
        if (store_cpl.rob_idx != op.rob_idx || store_cpl.dst_class != RegNone || store_cpl.dst != '0 ||
            store_cpl.data != '0 || (store_cpl.exception && store_cpl.refetch) ||
            (!store_cpl.exception && store_cpl.cause != '0))
          ref_model.error(now, $sformatf("store completion of %s: rob %0d class %0d dst %0d data %h refetch %0d cause %0d",
                                         op.name(), store_cpl.rob_idx, store_cpl.dst_class, store_cpl.dst,
                                         store_cpl.data, store_cpl.refetch, store_cpl.cause));
        if (store_cpl.exception != fault || (fault && store_cpl.cause != cause))
          ref_model.error(now, $sformatf("store %s completes with exception %0d cause %0d, expected %0d cause %0d",
                                         op.name(), store_cpl.exception, store_cpl.cause, fault, cause));
        op.completed = 1'b1;
        op.complete_cycle = now;
        op.exception = store_cpl.exception;
        op.refetch = store_cpl.refetch;
        if (store_cpl.refetch) begin
          ev_store_refetch = 1'b1;
          refetch_report(op, now);
        end
        if (fault && cause == CauseStoreMisaligned) ev_misaligned_store = 1'b1;
        if (fault && cause == CauseStoreAccess) ev_range_store = 1'b1;
      end
    end else if (store_cpl.valid) begin
      ref_model.error(now, $sformatf("store completion thread %0d seq %0d without a live store presented in cycle %0d",
                                     store_cpl.thread, store_cpl.seq, now - 2));
    end

    // Releases: loads in the cycle after their commit, stores once performed in order
    foreach (threads[t]) begin
      int unsigned expected_loads;
      expected_loads = threads[t].commit_loads.exists(now - 1) ? threads[t].commit_loads[now - 1] : 0;
      threads[t].commit_loads.delete(now - 1);
      if (releases[t].loads != lq_count_t'(expected_loads))
        ref_model.error(now, $sformatf("thread %0d releases %0d loads, %0d committed in the last cycle", t,
                                       releases[t].loads, expected_loads));
      threads[t].lq_used -= int'(releases[t].loads);
      ref_model.take_store_release(t, releases[t].stores, now);
      threads[t].sq_used -= int'(releases[t].stores);
      stores_released += releases[t].stores;
      if (now >= window_start && now < window_end) window_released += releases[t].stores;
    end

    // Slot requests at most once in eight cycles
    slot_at[now] = slot_req;
    slot_at.delete(now - 4);
    if (slot_req) begin
      slot_requests++;
      if (last_slot_req != Never && now - last_slot_req < SlotWait)
        ref_model.error(now, $sformatf("slot request %0d cycles after the last one", now - last_slot_req));
      last_slot_req = now;
    end

    // Careful mode held from a refetch report until the flush of that op and one performed op after it
    ref_model.write_error_due.delete(now - 1);
    foreach (threads[t]) begin
      tb_thread thread;
      bit must;
      thread = threads[t];
      must = thread.careful_op != null && now >= thread.careful_from &&
             !(thread.careful_op.killed && thread.careful_after != null && thread.careful_after.completed &&
               now > thread.careful_after.complete_cycle);
      if (must && !careful[t])
        ref_model.error(now, $sformatf("thread %0d left careful mode while %s, reported for refetch, %s", t,
                                       thread.careful_op.name(), thread.careful_op.killed ?
                                       "has no completed op dispatched after its flush" : "is alive"));
      if (!must && careful[t] && thread.careful_op != null && now > thread.careful_from) begin
        ref_model.error(now, $sformatf("thread %0d still careful in the cycle after %s completed", t,
                                       thread.careful_after.name()));
      end
      if (!must && thread.careful_op != null && now > thread.careful_from) thread.careful_op = null;
      if (careful[t] && !thread.careful_was && !(thread.careful_op != null && thread.reported.exists(now - 1)))
        ref_model.error(now, $sformatf("thread %0d enters careful mode with no refetch report", t));
      if (careful[t] && thread.careful_op != null && !thread.careful_op.killed && thread.young_flushed)
        ev_careful_held = 1'b1;
      if (thread.careful_op == null || thread.careful_op.killed) thread.young_flushed = 1'b0;
      thread.careful_was = careful[t];
      thread.reported.delete(now - 1);
      if (write_error[t]) ref_model.write_error_pulses[t]++;
      if (write_error[t] != (ref_model.write_error_due.exists(now) && ref_model.write_error_due[now][t]))
        ref_model.error(now, $sformatf("thread %0d write error output %0d, a write answered error in the last cycle %0d",
                                       t, write_error[t], ref_model.write_error_due.exists(now) &&
                                       ref_model.write_error_due[now][t]));
    end
  endfunction

  // Progress: the wait of a parked load from the cycle it is ready to its entry into A
  function void measure_late(tb_op op, int unsigned now);
    int unsigned exec;
    int unsigned from;
    exec = now - 2;
    if (op.wake_cycle != Never) begin
      from = op.wake_cycle + 1;
      if (threads[op.thread].last_late_exec + 1 > from) from = threads[op.thread].last_late_exec + 1;
      if (exec > from && exec - from > late_waits_max) late_waits_max = exec - from;
    end
    threads[op.thread].last_late_exec = exec;
  endfunction

  // Loads parked on a miss are ready at the fill of their line
  function void mark_ready(dc_line_t fill, int unsigned now);
    tb_op op;
    if (!fill.valid) return;
    foreach (threads[t]) begin
      for (int unsigned i = threads[t].head; i < threads[t].next; i++) begin
        op = threads[t].prog[i];
        if (op.is_load() && op.parked && op.line() == fill.line && op.wake_cycle == Never) op.wake_cycle = now;
      end
    end
  endfunction

  // Data cache port of this cycle
  function void cache_cycle(int unsigned now, dc_read_req_t read, dc_write_req_t write, bit quiet);
    cache_answer_e answer;
    int unsigned merged;
    tb_op op;
    cache.begin_cycle();
    cache.read_resp_next = '0;
    cache.write_resp_next = '0;
    read_req[now] = read;
    read_req.delete(now - 8);
    read_answer.delete(now - 8);
    write_req[now] = write;
    write_req.delete(now - 8);
    if (read.valid) begin
      if (read.addr < DefaultMemBase || read.addr >= DefaultMemLimit ||
          (read.addr & paddr_t'((1 << read.size) - 1)) != 0)
        ref_model.error(now, $sformatf("cache read of thread %0d at %h size %0d is outside memory or misaligned",
                                       read.thread, read.addr, read.size));
      read_answer[now] = cache.answer_read(read, now);
      if (cache.inval_now.valid && cache.inval_now.line == read.addr[PaddrW-1:LineOffsetW]) ev_inval_in_m = 1'b1;
    end
    // The drain presents a write in every cycle that begins with a ready store
    op = ref_model.ready_store(now);
    if (op != null && !write.valid) begin
      drain_idle++;
      if (check_drain)
        ref_model.error(now, $sformatf("no write while %s is ready to be sent (committed in %0d, last write %0d, ready from %0d, older fence %s)",
                                       op.name(), op.commit_cycle, op.last_write, op.ready_from,
                                       op.prev_fence == null ? "none" : op.prev_fence.released ? "released" :
                                       $sformatf("passed in %0d", ref_model.fence_pass_end(op.prev_fence))));
    end
    // Count the writes of other threads that go ahead of a thread with a ready store.
    // One more than the other threads is allowed, because the reference can see a store
    // ready a cycle before the drain does.
    if (check_round_robin) begin
      foreach (writes_passed[t]) begin
        if (ref_model.thread_ready_store(t, now) == null || write.valid && write.thread == thread_t'(t)) begin
          writes_passed[t] = 0;
        end else if (write.valid) begin
          writes_passed[t]++;
          if (writes_passed[t] > NumThreads)
            ref_model.error(now, $sformatf("thread %0d has had a ready store while %0d writes of other threads went first",
                                           t, writes_passed[t]));
        end
      end
    end
    if (write.valid) begin
      writes_sent++;
      if (now >= window_start && now < window_end) window_writes++;
      answer = cache.answer_write(write, now);
      ref_model.take_write(write, answer, now, merged);
      if (merged > 1) ev_merged_write = 1'b1;
      if (answer == CacheError) ev_write_error = 1'b1;
      if (answer inside {CacheMiss, CacheBusy, CacheConflict}) ev_write_retry = 1'b1;
      foreach (read_lines_now[i])
        if (read_threads_now[i] != write.thread && read_lines_now[i] == write.word[WordAddrW-1:LineOffsetW-WordOffsetW])
          ev_write_after_read = 1'b1;
    end
    foreach (ref_model.wrote_last[t]) begin
      ref_model.wrote_last[t] = write.valid && write.thread == thread_t'(t);
      ref_model.wrote_last_word[t] = write.word;
    end
    if (cache.external_next) cache.external_write();
    ref_model.take_fill(cache.fill_now, now);
    mark_ready(cache.fill_now, now);
    if (cache.fill_now.valid && read_req.exists(now - 1) && read_req[now - 1].valid &&
        read_answer[now - 1] == CacheMiss && read_req[now - 1].addr[PaddrW-1:LineOffsetW] == cache.fill_now.line)
      ev_fill_in_w = 1'b1;
    cache.take_line_events();
    cache.plan_next(now, quiet);
  endfunction

  // Cover event of a fence or careful condition met in a load's M cycle
  function void ordering_events(int unsigned now);
    tb_op load;
    tb_op op;
    load = load_at.exists(now - 1) ? load_at[now - 1] : null;
    if (load == null || load.killed) return;
    if (load.prev_fence != null && ref_model.fence_pass(load.prev_fence) == now) ev_fence_pass_in_m = 1'b1;
    op = store_at.exists(now) ? store_at[now] : null;
    if (op != null && op.thread == load.thread && op.index < load.index && threads[load.thread].careful_was)
      ev_careful_store_in_m = 1'b1;
    foreach (threads[load.thread].prog[i]) begin
      if (i >= load.index) break;
      if (i < threads[load.thread].head) continue;
      op = threads[load.thread].prog[i];
      if (op.is_load() && op.completed && op.complete_cycle == now && threads[load.thread].careful_was)
        ev_careful_load_in_m = 1'b1;
    end
  endfunction

  function void clear_events();
    {ev_forward_hit, ev_park_without_miss, ev_store_refetch, ev_load_refetch, ev_late_refetch} = '0;
    {ev_careful_held, ev_merged_write, ev_write_error, ev_write_retry, ev_read_error} = '0;
    {ev_misaligned_load, ev_misaligned_store, ev_range_load, ev_range_store, ev_killed_presented} = '0;
    {ev_flush_commit, ev_two_flushes, ev_fence_pass_in_m, ev_careful_store_in_m, ev_careful_load_in_m} = '0;
    {ev_write_before_read, ev_write_with_read, ev_write_after_read, ev_inval_in_m, ev_fill_in_w} = '0;
    {ev_seq_wrap, ev_lq_full, ev_sq_full, ev_late, ev_conflict, ev_flush_all, ev_partial_forward} = '0;
    ev_flush_dispatch = 1'b0;
    read_lines_now.delete();
    read_threads_now.delete();
  endfunction

  // Flush the dispatching thread in the cycle of its dispatch, killing some of the new slots
  function void decide_dispatch_flush(int unsigned now);
    tb_thread thread;
    if (!dispatch_next.valid || !chance(dispatch_flush_pct)) return;
    thread = threads[dispatch_next.thread];
    if (thread.flushed_now || thread.pattern == "litmus" || thread.pattern == "directed") return;
    flush(thread, rand_range(thread.head, thread.next - 1), 1'b0, 1'b1, now);
    thread.mispredicts++;
    ev_flush_dispatch = 1'b1;
  endfunction

  // Decide every core input of the next cycle
  function void decide(int unsigned now);
    decide_ports(now);
    decide_flushes(now);
    decide_commit(now);
    decide_dispatch(now);
    decide_dispatch_flush(now);
    eager_load = eager;
    eager = 1'b0;
  endfunction

  // Forget everything in flight at a reset of the block; programs go on from their oldest uncommitted op
  function void reset(int unsigned now);
    tb_thread thread;
    load_at.delete();
    store_at.delete();
    slot_at.delete();
    last_slot_req = Never;
    foreach (writes_passed[t]) writes_passed[t] = 0;
    foreach (threads[t]) begin
      thread = threads[t];
      foreach (ref_model.committed[t][i]) ref_model.committed[t][i].released = 1'b1;
      for (int unsigned i = thread.head; i < thread.next; i++) begin
        thread.prog[i].killed = 1'b1;
        thread.prog[i] = clone_op(thread.prog[i]);
      end
      thread.next = thread.head;
      thread.lq_next = '0;
      thread.sq_next = '0;
      thread.lq_used = 0;
      thread.sq_used = 0;
      thread.last_fence = null;
      thread.careful_op = null;
      thread.careful_after = null;
      thread.careful_was = 1'b0;
      thread.young_flush_pending = 1'b0;
      thread.commit_loads.delete();
      thread.young_flushed = 1'b0;
    end
    ref_model.reset();
    ref_model.write_error_answers = '{default: 0};
    ref_model.write_error_pulses = '{default: 0};
    dispatch_next = '0;
    load_next = '0;
    store_next = '0;
    commit_next = '0;
    foreach (flush_next[t]) flush_next[t] = '0;
  endfunction

  function bit all_done();
    foreach (threads[t]) if (threads[t].active && !threads[t].done()) return 1'b0;
    return 1'b1;
  endfunction

  function bit drained();
    foreach (threads[t]) if (ref_model.committed[t].size() != 0 || threads[t].sq_used != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Check the end of a run: every credit back, every op committed, nothing pending
  function void final_checks(int unsigned now);
    foreach (threads[t]) begin
      if (threads[t].lq_used != 0 || threads[t].sq_used != 0)
        ref_model.error(now, $sformatf("thread %0d holds %0d load and %0d store entries at the end", t,
                                       threads[t].lq_used, threads[t].sq_used));
      if (ref_model.write_error_pulses[t] != ref_model.write_error_answers[t])
        ref_model.error(now, $sformatf("thread %0d pulsed write error %0d times for %0d error answers", t,
                                       ref_model.write_error_pulses[t], ref_model.write_error_answers[t]));
    end
  endfunction
endclass
