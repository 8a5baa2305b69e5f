// Transaction-level reference model of the load-store unit

class tb_ref;
  tb_cache     cache;
  int unsigned errors;
  int unsigned max_errors;

  // Committed stores and fences of each thread not yet released, in program order
  tb_op        committed[NumThreads][$];

  // Source of the last committed load of each thread on each byte, for read coherence
  longint      chain_write[NumThreads][paddr_t];
  tb_op        chain_store[NumThreads][paddr_t];

  // Word written by each thread in the last cycle, to find a second write in flight
  bit          wrote_last[NumThreads];
  word_addr_t  wrote_last_word[NumThreads];

  // Write error answers and pulses seen, per thread
  int unsigned write_error_answers[NumThreads];
  int unsigned write_error_pulses[NumThreads];
  thread_mask_t write_error_due[int unsigned];

  // Figures for the report and the cover points
  int unsigned loads_checked, loads_forwarded, loads_partly_forwarded, merged_writes, stores_performed;
  int unsigned coherence_checks, fence_checks;

  function new(tb_cache cache);
    this.cache = cache;
    max_errors = arg("max_errors", 10);
  endfunction

  function void error(int unsigned now, string message);
    errors++;
    if (errors <= max_errors) $display("ERROR cycle %0d: %s", now, message);
  endfunction

  // Exception that the specification gives an access, or none
  function bit access_fault(tb_op op, output cause_t cause);
    longint unsigned last;
    if ((op.addr & paddr_t'((1 << op.size) - 1)) != 0) begin
      cause = op.is_load() ? CauseLoadMisaligned : CauseStoreMisaligned;
      return 1'b1;
    end
    last = op.full_addr + (1 << op.size);
    if (op.full_addr < xlen_t'(DefaultMemBase) || last > longint'(DefaultMemLimit) ||
        op.full_addr > xlen_t'(DefaultMemLimit)) begin
      cause = op.is_load() ? CauseLoadAccess : CauseStoreAccess;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fence passed by cycle: committed, and every store older than it performed
  function int unsigned fence_pass(tb_op fence);
    int unsigned pass;
    if (fence == null) return 0;
    if (!fence.committed) return Never;
    pass = fence.commit_cycle;
    foreach (fence.older_stores[i]) begin
      if (!fence.older_stores[i].performed) return Never;
      if (fence.older_stores[i].perform_cycle + 1 > pass) pass = fence.older_stores[i].perform_cycle + 1;
    end
    return pass;
  endfunction

  // Expected value of a load completing in cycle now from a cache read in now - 1
  function void expect_load(tb_op op, tb_op prog[$], lsu_cpl_t cpl, int unsigned now, bit read_error);
    int unsigned read_cycle;
    int unsigned lane;
    bit found[WordBytes];
    xlen_t word;
    xlen_t raw;
    cause_t cause;
    int unsigned forwarded;
    tb_op store;

    read_cycle = now - 1;
    op.read_cycle = read_cycle;
    op.completed = 1'b1;
    op.complete_cycle = now;
    op.exception = cpl.exception;
    op.cause = cpl.cause;
    op.refetch = cpl.refetch;
    op.result = cpl.data;
    op.value_ok = 1'b0;
    op.value_note = "";

    // Completion fields echoed from the request
    if (cpl.rob_idx != op.rob_idx || cpl.dst_class != op.dst_class || cpl.dst != op.dst) begin
      op.value_note = $sformatf("completion of %s echoes rob %0d class %0d dst %0d, expected %0d %0d %0d",
                                op.name(), cpl.rob_idx, cpl.dst_class, cpl.dst, op.rob_idx,
                                op.dst_class, op.dst);
      return;
    end
    if ((cpl.exception && (cpl.refetch || cpl.data != '0)) || (!cpl.exception && cpl.cause != '0)) begin
      op.value_note = $sformatf("completion of %s: exception %0d cause %0d refetch %0d data %h",
                                op.name(), cpl.exception, cpl.cause, cpl.refetch, cpl.data);
      return;
    end

    // Exceptions
    if (access_fault(op, cause)) begin
      if (!cpl.exception || cpl.cause != cause)
        op.value_note = $sformatf("%s must fault with cause %0d, completion has exception %0d cause %0d",
                                  op.name(), cause, cpl.exception, cpl.cause);
      else op.value_ok = 1'b1;
      return;
    end
    if (cpl.exception) begin
      if (cpl.cause == CauseLoadAccess && read_error) begin
        op.value_ok = 1'b1;
        op.expect_error = 1'b1;
      end else begin
        op.value_note = $sformatf("%s faults with cause %0d, but %s", op.name(), cpl.cause,
                                  read_error ? "only cause 5 follows a read error" :
                                  "the access is legal and its cache read was not answered error");
      end
      return;
    end

    // Take each byte from the youngest older own store not performed at the start of the read, else memory
    foreach (found[i]) found[i] = 1'b0;
    foreach (op.source_store[i]) op.source_store[i] = null;
    forwarded = 0;
    for (int i = int'(op.index) - 1; i >= 0; i--) begin
      store = prog[i];
      if (store == null || store.released) break;
      if (!store.is_store() || store.trapped || store.word() != op.word()) continue;
      for (lane = 0; lane < WordBytes; lane++) begin
        if (!op.mask[lane] || found[lane] || !store.mask[lane]) continue;
        found[lane] = 1'b1;
        // A store is performed at the end of the cycle of its answer, so a load read in that
        // cycle still forwards it, which matters when the answer is an error
        if (!(store.performed && store.perform_cycle + 1 < read_cycle)) begin
          op.source_store[lane] = store;
          word[8*lane+:8] = store.lane_byte(lane);
          forwarded++;
        end
      end
    end
    for (lane = 0; lane < WordBytes; lane++) begin
      if (!op.mask[lane] || op.source_store[lane] != null) continue;
      word[8*lane+:8] = cache.byte_before({op.word(), 3'(lane)});
      op.source_write[lane] = cache.writer_before({op.word(), 3'(lane)});
    end
    raw = word >> (8 * op.addr[WordOffsetW-1:0]);
    op.expected = format_load(op.kind, raw);
    op.forwarded = forwarded != 0;
    if (forwarded != 0 && forwarded != (1 << op.size)) loads_partly_forwarded++;
    if (cpl.data != op.expected) begin
      op.value_note = $sformatf("%s read in cycle %0d returned %h, expected %h (%0d of %0d bytes forwarded)",
                                op.name(), read_cycle, cpl.data, op.expected, forwarded, 1 << op.size);
      return;
    end

    // A load younger than a fence reads after the fence has passed
    if (op.prev_fence != null && fence_pass(op.prev_fence) > read_cycle) begin
      op.value_note = $sformatf("%s read in cycle %0d, before its older fence %s passed (cycle %0d)",
                                op.name(), read_cycle, op.prev_fence.name(), fence_pass(op.prev_fence));
      return;
    end
    op.value_ok = 1'b1;
  endfunction

  // Position of a byte source in the coherence order of its byte
  function longint position(longint write, tb_op store);
    if (store == null) return write;
    if (store.performed) return store.write_id;
    return Unresolved;
  endfunction

  // Check a committed load: its value, and read coherence with the thread's last load on each byte
  function void commit_load(tb_op op, int unsigned now);
    paddr_t addr;
    longint older_pos, newer_pos;
    tb_op old_store;
    loads_checked++;
    if (op.forwarded) loads_forwarded++;
    if (!op.value_ok) begin
      error(now, {"committed load: ", op.value_note});
      return;
    end
    if (op.exception) return;
    if (op.prev_fence != null) fence_checks++;
    for (int lane = 0; lane < WordBytes; lane++) begin
      if (!op.mask[lane]) continue;
      addr = {op.word(), 3'(lane)};
      if (chain_write[op.thread].exists(addr)) begin
        old_store = chain_store[op.thread][addr];
        if (!(old_store != null && old_store.perform_error) &&
            !(op.source_store[lane] != null && op.source_store[lane].perform_error)) begin
          coherence_checks++;
          older_pos = position(chain_write[op.thread][addr], old_store);
          newer_pos = position(op.source_write[lane], op.source_store[lane]);
          if (newer_pos < older_pos || (older_pos == Unresolved && newer_pos == Unresolved &&
                                 op.source_store[lane].index < old_store.index))
            error(now, $sformatf({"read coherence: %s read byte %h from write %0d, an older load of ",
                                  "the thread had read write %0d"}, op.name(), addr, newer_pos, older_pos));
        end
      end
      chain_write[op.thread][addr] = op.source_write[lane];
      chain_store[op.thread][addr] = op.source_store[lane];
    end
  endfunction

  // A committed store starts the read-coherence chains of its bytes again
  function void commit_store(tb_op op);
    committed[op.thread].push_back(op);
    if (!op.is_store()) return;
    for (int lane = 0; lane < WordBytes; lane++) begin
      if (!op.mask[lane]) continue;
      chain_write[op.thread].delete({op.word(), 3'(lane)});
      chain_store[op.thread].delete({op.word(), 3'(lane)});
    end
  endfunction

  function void clear_chains();
    foreach (chain_write[t]) begin
      chain_write[t].delete();
      chain_store[t].delete();
    end
  endfunction

  // Match a write request with the oldest committed unperformed store of its word and the stores merged with it
  function void take_write(dc_write_req_t req, cache_answer_e answer, int unsigned now, output int unsigned merged);
    int unsigned thread;
    int first;
    tb_op group[$];
    tb_op store;
    byte_mask_t mask;
    xlen_t data;
    int last;
    int unsigned pass;
    longint id;

    thread = req.thread;
    merged = 0;
    if (wrote_last[thread] && wrote_last_word[thread] == req.word)
      error(now, $sformatf("thread %0d writes word %h while its write of the last cycle is unanswered",
                           thread, req.word));
    first = -1;
    foreach (committed[thread][i]) begin
      if (committed[thread][i].is_store() && !committed[thread][i].performed &&
          committed[thread][i].word() == req.word) begin
        first = i;
        break;
      end
    end
    if (first < 0) begin
      error(now, $sformatf("write of thread %0d to word %h mask %b has no committed unperformed store",
                           thread, req.word, req.mask));
      return;
    end

    // Merge the contiguous run of stores to the word committed before this cycle; any other entry
    // (a fence, a store to another word, a store committed in this cycle) ends it
    group.push_back(committed[thread][first]);
    for (int i = first + 1; i < committed[thread].size(); i++) begin
      store = committed[thread][i];
      if (!store.is_store() || store.word() != req.word || store.commit_cycle >= now || store.performed) break;
      group.push_back(store);
    end
    last = group.size() - 1;
    mask = '0;
    data = '0;
    for (int g = 0; g <= last; g++) begin
      for (int lane = 0; lane < WordBytes; lane++) begin
        if (!group[g].mask[lane]) continue;
        mask[lane] = 1'b1;
        data[8*lane+:8] = group[g].lane_byte(lane);
      end
    end
    for (int lane = 0; lane < WordBytes; lane++) if (!mask[lane]) data[8*lane+:8] = req.data[8*lane+:8];
    if (mask != req.mask || data != req.data) begin
      error(now, $sformatf({"write of thread %0d to word %h: mask %b data %h, expected mask %b data %h ",
                            "from the run of %0d stores starting at %s"}, thread, req.word, req.mask, req.data,
                           mask, data, last + 1, group[0].name()));
      return;
    end

    // Stores younger than a fence are sent after it passes
    pass = fence_pass(group[0].prev_fence);
    if (pass > now)
      error(now, $sformatf("write of %s sent before its older fence %s passed", group[0].name(),
                           group[0].prev_fence.name()));
    merged = last + 1;
    for (int g = 0; g <= last; g++) begin
      group[g].last_write = now;
      case (answer)
        CacheMiss, CacheBusy: begin
          group[g].wait_fill = answer == CacheMiss ? 1 : 2;
          group[g].wait_since = now;
        end
        CacheConflict: group[g].ready_from = now + 2;
        default: ;
      endcase
    end
    if (answer == CacheDone || answer == CacheError) begin
      if (answer == CacheDone) id = cache.write_word(req.word, req.mask, req.data);
      else begin
        cache.write_count++;
        id = cache.write_count;
        write_error_answers[thread]++;
        if (!write_error_due.exists(now + 2)) write_error_due[now + 2] = '0;
        write_error_due[now + 2][thread] = 1'b1;
      end
      for (int g = 0; g <= last; g++) begin
        group[g].performed = 1'b1;
        group[g].perform_error = answer == CacheError;
        group[g].perform_cycle = now;
        group[g].write_id = id;
        stores_performed++;
      end
      if (last > 0) merged_writes++;
    end
  endfunction

  // Wake the stores that wait for this fill, ready from the cycle after it and Q+2 at the earliest
  function void take_fill(dc_line_t fill, int unsigned now);
    tb_op store;
    if (!fill.valid) return;
    foreach (committed[t]) begin
      foreach (committed[t][i]) begin
        store = committed[t][i];
        if (store.wait_fill == 0 || store.wait_since > now) continue;
        if (store.wait_fill == 1 && store.line() != fill.line) continue;
        store.wait_fill = 0;
        store.ready_from = now + 1 > store.wait_since + 2 ? now + 1 : store.wait_since + 2;
      end
    end
  endfunction

  // End of the cycle in which a fence passes: the first cycle at whose start it is committed and
  // every older store is performed
  function int unsigned fence_pass_end(tb_op fence);
    int unsigned pass;
    if (!fence.committed) return Never;
    pass = fence.commit_cycle + 1;
    foreach (fence.older_stores[i]) begin
      if (!fence.older_stores[i].performed) return Never;
      if (fence.older_stores[i].perform_cycle + 2 > pass) pass = fence.older_stores[i].perform_cycle + 2;
    end
    return pass;
  endfunction

  // A fence counts as passed from the cycle after it passes
  function bit fence_passed_at(tb_op fence, int unsigned now);
    int unsigned pass;
    if (fence == null || fence.released) return 1'b1;
    pass = fence_pass_end(fence);
    return pass != Never && now > pass;
  endfunction

  // First store of any thread that is ready to be sent at the start of cycle now
  function tb_op ready_store(int unsigned now);
    tb_op store;
    foreach (committed[t]) begin
      store = thread_ready_store(t, now);
      if (store != null) return store;
    end
    return null;
  endfunction

  // First store of one thread that is ready to be sent at the start of cycle now
  function tb_op thread_ready_store(int unsigned t, int unsigned now);
    tb_op store;
    bit blocked;
    foreach (committed[t][i]) begin
      store = committed[t][i];
      if (!store.is_store() || store.performed || store.commit_cycle >= now) continue;
      if (store.last_write == now - 1 || store.wait_fill != 0 || store.ready_from > now) continue;
      if (!fence_passed_at(store.prev_fence, now)) continue;
      blocked = 1'b0;
      for (int j = 0; j < i; j++)
        if (committed[t][j].is_store() && committed[t][j].word() == store.word() &&
            !(committed[t][j].performed && committed[t][j].perform_cycle + 1 < now))
          blocked = 1'b1;
      if (!blocked) return store;
    end
    return null;
  endfunction

  // Number of leading committed stores and fences of a thread that may be released in cycle now
  function int unsigned releasable(int unsigned thread, int unsigned now);
    int unsigned count;
    count = 0;
    foreach (committed[thread][i]) begin
      if (committed[thread][i].is_store() &&
          !(committed[thread][i].performed && committed[thread][i].perform_cycle + 1 < now)) break;
      if (committed[thread][i].is_fence() && !(fence_pass(committed[thread][i]) < now)) break;
      count++;
    end
    return count;
  endfunction

  // Check the store release of a thread and drop the released entries
  function void take_store_release(int unsigned thread, int unsigned count, int unsigned now);
    int unsigned allowed;
    if (count == 0) return;
    allowed = releasable(thread, now);
    if (count > allowed) begin
      error(now, $sformatf("thread %0d releases %0d stores, only %0d are performed in order", thread,
                           count, allowed));
      count = allowed;
    end
    repeat (count) begin
      committed[thread][0].released = 1'b1;
      void'(committed[thread].pop_front());
    end
  endfunction

  // Forget the state of the block at its reset
  function void reset();
    foreach (committed[t]) committed[t].delete();
    clear_chains();
    foreach (wrote_last[t]) wrote_last[t] = 1'b0;
    write_error_due.delete();
  endfunction
endclass
