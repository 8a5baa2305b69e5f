// Directed scenes of the ordering rules

typedef enum int {
  SitChangedReading,
  SitSnoopInM,
  SitSnoopInW,
  SitSnoopBeforeM,
  SitFillInRequest,
  SitFillInAnswer,
  SitDoubleRefetch,
  SitRefetchAfterCareful,
  SitFenceAnswerInM,
  SitFencePassInM,
  SitCarefulLoadInM,
  SitStoreBeforeLoad,
  SitStoreWithLoad,
  SitStoreAfterLoad,
  SitCarefulPark,
  SitMispredictAfterFlush,
  SitMispredictBeforeFlush
} situation_e;

localparam int unsigned NumSituations = 17;
localparam int unsigned HistoryCycles = 256;
localparam int unsigned MaxRounds = 6;

class tb_directed;
  tb_core      core;
  tb_cache     cache;
  tb_ref       ref_model;

  // Scenes of the test, the one running and its rounds
  string       scenes[$];
  int unsigned scene_index;
  string       scene;
  bit          finished;
  int unsigned round;
  int unsigned anchor[int unsigned];

  // Ops of the scene: thread and program index, the op placed in each round, the ops of the last round
  int unsigned op_thread[$];
  int unsigned op_index[$];
  tb_op        placed[int unsigned];
  tb_op        last_ops[$];

  // Situations each scene must reach, and those reached in this cycle
  situation_e  wanted[$];
  bit          reached[NumSituations];
  bit          now_reached[NumSituations];

  // Ports seen in the last cycles
  lsu_load_req_t  load_seen[int unsigned];
  lsu_store_req_t store_seen[int unsigned];
  lsu_commit_t    commit_seen[int unsigned];
  lsu_flush_t     flush_seen[int unsigned];
  lsu_status_t    status_seen[int unsigned];
  lsu_cpl_t       load_cpl_seen[int unsigned];
  lsu_cpl_t       late_cpl_seen[int unsigned];
  lsu_cpl_t       store_cpl_seen[int unsigned];
  thread_mask_t   careful_seen[int unsigned];
  dc_read_req_t   read_seen[int unsigned];
  dc_write_req_t  write_seen[int unsigned];
  dc_write_resp_t write_answer_seen[int unsigned];
  dc_line_t       fill_seen[int unsigned];
  lsu_release_t   release_seen[int unsigned];

  // Counts of the scene at the ports
  int unsigned refetch_reports[NumThreads];
  int unsigned fills;
  int unsigned writes;
  int unsigned careful_fall;
  int unsigned report_cycle;

  // Words of the scenes: x on the hot line, y and z on two other lines, and x before the scene
  paddr_t      x, y, z;
  xlen_t       old_x;

  function new(tb_core core, tb_cache cache, tb_ref ref_model);
    string list;
    int unsigned from;
    this.core = core;
    this.cache = cache;
    this.ref_model = ref_model;
    x = cache.hot_base;
    y = cache.spread_base;
    z = cache.spread_base + paddr_t'(2 * LineBytes);

    // Split the scene list at commas
    list = arg_string("scenes", "");
    from = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > from) scenes.push_back(list.substr(from, i - 1));
        from = i + 1;
      end
    end
    if (scenes.size() == 0) $fatal(1, "directed mode needs +scenes");

    // Quiet cache and core, so that only the placed events happen
    cache.miss_pct = 0;
    cache.busy_pct = 0;
    cache.conflict_pct = 0;
    cache.read_error_pct = 0;
    cache.write_miss_pct = 0;
    cache.write_busy_pct = 0;
    cache.write_conflict_pct = 0;
    cache.write_error_pct = 0;
    cache.evict_permille = 0;
    cache.external_permille = 0;
    cache.cold = 0;
    core.delay_max = 0;
    core.long_pct = 0;
    core.mispredict_permille = 0;
    core.dispatch_flush_pct = 0;
    core.commit_cut_pct = 0;
    core.young_flush_pct = 0;
    core.flush_all_pct = 0;
    core.misalign_pct = 0;
    core.range_pct = 0;
    core.dispatch_pct = 100;
    core.load_port_pct = 100;
    core.store_port_pct = 100;
    core.commit_pct = 100;
    core.oldest_first_pct = 100;
    core.dispatch_min = DispatchWidth;
    core.directed = 1'b1;
    foreach (core.threads[t]) begin
      core.threads[t].active = t < 2;
      core.threads[t].target = 0;
      core.threads[t].pattern = "directed";
    end
  endfunction

  function tb_op op(int unsigned k);
    return core.threads[op_thread[k]].prog[op_index[k]];
  endfunction

  // Op k as placed in round r
  function tb_op at(int unsigned r, int unsigned k);
    if (placed.exists(r * 16 + k)) return placed[r * 16 + k];
    return null;
  endfunction

  // Add an op of the scene; placed ops are held until the scene gives their cycle
  function int unsigned add(int unsigned thread, access_e kind, paddr_t addr);
    tb_op added;
    added = new(thread, core.threads[thread].prog.size());
    core.shape(core.threads[thread], added, kind, addr, 0);
    added.hold = kind != KindFence;
    core.threads[thread].prog.push_back(added);
    op_thread.push_back(thread);
    op_index.push_back(added.index);
    return op_thread.size() - 1;
  endfunction

  // Start the next scene: its programs and the situations it must reach
  function void start(int unsigned now);
    int unsigned k;
    scene = scenes[scene_index];
    op_thread.delete();
    op_index.delete();
    placed.delete();
    last_ops.delete();
    anchor.delete();
    wanted.delete();
    round = 0;
    fills = 0;
    writes = 0;
    careful_fall = Never;
    report_cycle = Never;
    old_x = cache.read_word(x[PaddrW-1:WordOffsetW]);
    foreach (refetch_reports[t]) refetch_reports[t] = 0;
    foreach (reached[i]) reached[i] = 1'b0;
    core.threads[0].hold_refetch_flush = 1'b0;
    case (scene)
      "changed_reading", "careful_load_in_m": begin
        k = add(1, KindLd, x);
        k = add(1, KindLd, x);
        k = add(0, KindSd, x);
        wanted.push_back(scene == "changed_reading" ? SitChangedReading : SitCarefulLoadInM);
      end
      "snoop_in_m", "snoop_in_w", "snoop_before_m": begin
        k = add(0, KindLd, x);
        k = add(0, KindLd, x);
        k = add(1, KindSd, x);
        wanted.push_back(scene == "snoop_in_m" ? SitSnoopInM : scene == "snoop_in_w" ? SitSnoopInW : SitSnoopBeforeM);
      end
      "fill_in_request", "fill_in_answer": begin
        k = add(0, KindSd, y);
        k = add(0, KindLd, y);
        wanted.push_back(scene == "fill_in_request" ? SitFillInRequest : SitFillInAnswer);
      end
      "double_refetch": begin
        k = add(0, KindSd, x);
        k = add(0, KindSb, x + 3);
        k = add(0, KindLd, x);
        wanted.push_back(SitDoubleRefetch);
        wanted.push_back(SitRefetchAfterCareful);
      end
      "fence_answer_in_m": begin
        k = add(0, KindSd, y);
        k = add(0, KindFence, '0);
        k = add(0, KindLd, x);
        wanted.push_back(SitFenceAnswerInM);
      end
      "fence_pass_in_m": begin
        k = add(0, KindLd, y);
        k = add(0, KindFence, '0);
        k = add(0, KindLd, x);
        wanted.push_back(SitFencePassInM);
      end
      "store_before_load", "store_with_load", "store_after_load": begin
        k = add(0, KindSd, x);
        k = add(0, KindLd, x);
        wanted.push_back(scene == "store_before_load" ? SitStoreBeforeLoad : scene == "store_with_load" ?
                         SitStoreWithLoad : SitStoreAfterLoad);
      end
      "careful_park": begin
        k = add(0, KindLd, y);
        k = add(0, KindSd, x);
        k = add(0, KindLd, x);
        wanted.push_back(SitCarefulPark);
      end
      "mispredict_after_flush", "mispredict_before_flush": begin
        k = add(0, KindSd, x);
        k = add(0, KindLd, x);
        k = add(0, KindSd, z);
        wanted.push_back(scene == "mispredict_after_flush" ? SitMispredictAfterFlush : SitMispredictBeforeFlush);
        core.threads[0].hold_refetch_flush = scene == "mispredict_before_flush";
      end
      default: $fatal(1, "unknown scene %s", scene);
    endcase
    foreach (core.threads[t]) begin
      core.threads[t].target = core.threads[t].prog.size();
      core.threads[t].start_cycle = now + 2;
    end
    $display("[lsu_tb] scene %s starts at cycle %0d", scene, now);
  endfunction

  // A new round begins when every op not committed is dispatched, not yet placed, and one of them is new
  function bit round_ready();
    bit fresh;
    tb_op current;
    fresh = 1'b0;
    foreach (op_thread[k]) begin
      current = op(k);
      if (current.committed) continue;
      if (op_index[k] >= core.threads[op_thread[k]].next) return 1'b0;
      if (current.is_fence()) continue;
      if (current.present_at != Never || current.presentations != 0 || current.completed) return 1'b0;
      if (k >= last_ops.size() || current != last_ops[k]) fresh = 1'b1;
    end
    return fresh;
  endfunction

  function void place(int unsigned k, int unsigned when);
    op(k).present_at = when;
  endfunction

  // Place the held ops of a round one after the other, three cycles apart
  function void place_in_order(int unsigned a);
    int unsigned when;
    when = a;
    foreach (op_thread[k]) begin
      if (op(k).committed || op(k).is_fence()) continue;
      place(k, when);
      when += 3;
    end
  endfunction

  // Mispredict that kills op k and every later op of its thread
  function void mispredict(int unsigned k, int unsigned when);
    core.threads[op_thread[k]].mispredict_at = when;
    core.threads[op_thread[k]].mispredict_first = op_index[k];
  endfunction

  // Give the cycles of one round, from anchor a
  function void place_round(int unsigned a);
    case (scene)
      "changed_reading", "careful_load_in_m": begin
        if (round == 1) begin
          place(2, a);
          op(2).commit_at = a + 4;
          place(1, a + 4);
          place(0, a + 5);
        end else if (scene == "careful_load_in_m" && round == 2) begin
          place(0, a);
          place(1, a + 1);
        end else place_in_order(a);
      end
      "snoop_in_m", "snoop_in_w", "snoop_before_m": begin
        // Young load in a+4 (M in a+5), older in a+5, the write in a+5, a+6 or a+4
        if (round == 1) begin
          place(2, a);
          place(1, a + 4);
          place(0, a + 5);
          op(2).commit_at = scene == "snoop_in_m" ? a + 4 : scene == "snoop_in_w" ? a + 5 : a + 3;
        end else place_in_order(a);
      end
      "fill_in_request", "fill_in_answer": begin
        // The write goes out in a+7 to a line taken away in a+5
        place(0, a);
        place(1, a + 1);
        op(0).commit_at = a + 6;
        cache.placed_inval[a + 5] = op(0).line();
        cache.placed_write[a + 7] = CacheMiss;
        cache.placed_fill[scene == "fill_in_request" ? a + 7 : a + 8] = op(0).line();
      end
      "double_refetch": begin
        if (round == 1) begin
          place(2, a);
          place(1, a + 1);
          place(0, a + 2);
        end else if (round == 2) begin
          place(0, a);
          place(2, a + 2);
          place(1, a + 3);
        end else begin
          place(2, a);
          place(1, a + 2);
        end
      end
      "fence_answer_in_m": begin
        // Write in a+5 answered in a+6, the load's M
        place(0, a);
        op(0).commit_at = a + 4;
        place(2, a + 5);
      end
      "fence_pass_in_m": begin
        // Fence committed in a+4 passes at the end of a+5, the load's M
        place(0, a);
        op(0).commit_at = a + 4;
        place(2, a + 4);
      end
      "store_before_load", "store_with_load", "store_after_load": begin
        if (round == 1) begin
          place(0, scene == "store_before_load" ? a : scene == "store_with_load" ? a + 1 : a + 2);
          place(1, a + 1);
        end else place_in_order(a);
      end
      "careful_park": begin
        if (round == 1) place(0, a);
        place(2, a + 3);
        place(1, a + 4);
      end
      "mispredict_after_flush", "mispredict_before_flush": begin
        if (round == 1) begin
          place(1, a);
          place(2, a + 1);
          place(0, a + 2);
        end else if (scene == "mispredict_after_flush" && round == 2) begin
          mispredict(2, a);
        end else begin
          place(2, a);
          place(1, a + 3);
          place(0, a + 5);
        end
      end
      default: ;
    endcase
  endfunction

  // Plan the next cycles at the end of cycle now
  function void plan(int unsigned now);
    if (finished) return;
    if (scene == "mispredict_before_flush" && report_cycle != Never) begin
      // Kill the last store in the cycle after the report, let the refetch flush come two cycles later
      if (now == report_cycle) mispredict(2, now + 1);
      if (now == report_cycle + 2) core.threads[0].hold_refetch_flush = 1'b0;
    end
    if (!round_ready()) return;
    round++;
    if (round > MaxRounds) begin
      ref_model.error(now, $sformatf("scene %s: more than %0d rounds", scene, MaxRounds));
      finished = 1'b1;
      return;
    end
    anchor[round] = now + 2;
    place_round(now + 2);
    last_ops.delete();
    foreach (op_thread[k]) begin
      last_ops.push_back(op(k));
      if (!op(k).committed) placed[round * 16 + k] = op(k);
    end
  endfunction

  // Port helpers over the history
  function bit load_in(int unsigned c, tb_op which);
    return which != null && load_seen.exists(c) && load_seen[c].valid &&
           load_seen[c].thread == thread_t'(which.thread) && load_seen[c].seq == which.seq;
  endfunction

  function bit store_in(int unsigned c, tb_op which);
    return which != null && store_seen.exists(c) && store_seen[c].valid &&
           store_seen[c].thread == thread_t'(which.thread) && store_seen[c].seq == which.seq;
  endfunction

  function bit write_in(int unsigned c, int unsigned thread, line_addr_t line);
    return write_seen.exists(c) && write_seen[c].valid && write_seen[c].thread == thread_t'(thread) &&
           write_seen[c].word[WordAddrW-1:LineOffsetW-WordOffsetW] == line;
  endfunction

  function bit answer_in(int unsigned c, cache_answer_e answer);
    return write_answer_seen.exists(c) && write_answer_seen[c].valid && write_answer_seen[c].answer == answer;
  endfunction

  function bit fill_in(int unsigned c, line_addr_t line);
    return fill_seen.exists(c) && fill_seen[c].valid && fill_seen[c].line == line;
  endfunction

  function bit careful_in(int unsigned c, int unsigned thread);
    return careful_seen.exists(c) && careful_seen[c][thread];
  endfunction

  function bit cpl_is(lsu_cpl_t cpl, tb_op which);
    return which != null && cpl.valid && cpl.thread == thread_t'(which.thread) && cpl.seq == which.seq;
  endfunction

  function bit status_in(int unsigned c, tb_op which, load_status_e status);
    return which != null && status_seen.exists(c) && status_seen[c].valid &&
           status_seen[c].thread == thread_t'(which.thread) && status_seen[c].seq == which.seq &&
           status_seen[c].status == status;
  endfunction

  function bit read_in(int unsigned c, tb_op which);
    return which != null && read_seen.exists(c) && read_seen[c].valid &&
           read_seen[c].thread == thread_t'(which.thread) && read_seen[c].addr == which.addr;
  endfunction

  // Flush of cycle c kills seq, as the flush rule gives
  function bit kills(int unsigned c, int unsigned thread, seq_t seq);
    if (!flush_seen.exists(c * NumThreads + thread) || !flush_seen[c * NumThreads + thread].valid) return 1'b0;
    return flush_seen[c * NumThreads + thread].all ||
           seq_t'(seq - flush_seen[c * NumThreads + thread].boundary) < seq_t'(SeqHalf);
  endfunction

  // Take the ports of cycle now, count the scene's events and find its situations
  function void observe(int unsigned now, lsu_load_req_t load, lsu_store_req_t store, lsu_commit_t commit,
                        lsu_flush_t [NumThreads-1:0] flush, lsu_status_t status, lsu_cpl_t load_cpl,
                        lsu_cpl_t late_cpl, lsu_cpl_t store_cpl, thread_mask_t careful, dc_read_req_t read,
                        dc_write_req_t write, dc_write_resp_t write_answer, dc_line_t fill,
                        lsu_release_t [NumThreads-1:0] releases);
    tb_op a, b, c;
    foreach (now_reached[i]) now_reached[i] = 1'b0;
    load_seen[now] = load;
    store_seen[now] = store;
    commit_seen[now] = commit;
    for (int t = 0; t < NumThreads; t++) flush_seen[now * NumThreads + t] = flush[t];
    status_seen[now] = status;
    load_cpl_seen[now] = load_cpl;
    late_cpl_seen[now] = late_cpl;
    store_cpl_seen[now] = store_cpl;
    careful_seen[now] = careful;
    read_seen[now] = read;
    write_seen[now] = write;
    write_answer_seen[now] = write_answer;
    fill_seen[now] = fill;
    release_seen[now] = releases[0];
    if (now >= HistoryCycles) forget(now - HistoryCycles);
    if (finished || scene == "") return;

    // Count refetch reports, fills and writes of the scene
    foreach (refetch_reports[t]) begin
      if (load_cpl.valid && load_cpl.refetch && load_cpl.thread == thread_t'(t)) refetch_reports[t]++;
      if (late_cpl.valid && late_cpl.refetch && late_cpl.thread == thread_t'(t)) refetch_reports[t]++;
      if (store_cpl.valid && store_cpl.refetch && store_cpl.thread == thread_t'(t)) refetch_reports[t]++;
    end
    if (fill.valid) fills++;
    if (write.valid) writes++;
    if (report_cycle != Never && now > report_cycle && !careful[0] && careful_fall == Never) careful_fall = now;
    if (store_cpl.valid && store_cpl.refetch && op_thread.size() > 0 && cpl_is(store_cpl, at(1, 0)))
      report_cycle = now;

    // Situations, each at the cycle of its last event
    if (round == 0) return;
    case (scene)
      "changed_reading": begin
        a = at(1, 0);
        b = at(1, 1);
        if (load_in(now - 1, b) && load_in(now, a) && write_in(now, 0, a.line())) now_reached[SitChangedReading] = 1'b1;
      end
      "snoop_in_m", "snoop_in_w", "snoop_before_m": begin
        a = at(1, 0);
        b = at(1, 1);
        if (scene == "snoop_in_m" && load_in(now - 1, b) && load_in(now, a) && write_in(now, 1, a.line()))
          now_reached[SitSnoopInM] = 1'b1;
        if (scene == "snoop_in_w" && load_in(now - 2, b) && load_in(now - 1, a) && write_in(now, 1, a.line()))
          now_reached[SitSnoopInW] = 1'b1;
        if (scene == "snoop_before_m" && load_in(now - 1, b) && load_in(now, a) && write_in(now - 1, 1, a.line()))
          now_reached[SitSnoopBeforeM] = 1'b1;
      end
      "fill_in_request", "fill_in_answer": begin
        a = at(1, 0);
        if (a != null && write_in(now - 1, 0, a.line()) && answer_in(now, CacheMiss)) begin
          if (scene == "fill_in_request" && fill_in(now - 1, a.line())) now_reached[SitFillInRequest] = 1'b1;
          if (scene == "fill_in_answer" && fill_in(now, a.line())) now_reached[SitFillInAnswer] = 1'b1;
        end
      end
      "double_refetch": begin
        if (load_in(now - 2, at(1, 2)) && store_in(now - 1, at(1, 1)) && store_in(now, at(1, 0)))
          now_reached[SitDoubleRefetch] = 1'b1;
        // After the refetch flush the older store completes its search, then the load and the partial store meet
        a = at(2, 0);
        if (a != null && a.completed && !a.refetch && a.complete_cycle < now && load_in(now - 1, at(2, 2)) &&
            store_in(now, at(2, 1)))
          now_reached[SitRefetchAfterCareful] = 1'b1;
      end
      "fence_answer_in_m": begin
        a = at(1, 2);
        if (load_in(now - 1, a) && write_in(now - 1, 0, at(1, 0).line()) && answer_in(now, CacheDone))
          now_reached[SitFenceAnswerInM] = 1'b1;
      end
      "fence_pass_in_m": begin
        a = at(1, 2);
        if (load_in(now, a) && commit.valid && commit.thread == 0 && commit.stores != 0 &&
            op(1).committed && op(1).commit_cycle == now)
          now_reached[SitFencePassInM] = 1'b1;
      end
      "careful_load_in_m": begin
        a = at(2, 0);
        b = at(2, 1);
        if (load_in(now - 2, a) && load_in(now - 1, b) && cpl_is(load_cpl, a) && careful[1])
          now_reached[SitCarefulLoadInM] = 1'b1;
      end
      "store_before_load", "store_with_load", "store_after_load": begin
        a = at(1, 0);
        b = at(1, 1);
        if (scene == "store_before_load" && store_in(now - 1, a) && load_in(now, b)) now_reached[SitStoreBeforeLoad] = 1'b1;
        if (scene == "store_with_load" && store_in(now, a) && load_in(now, b)) now_reached[SitStoreWithLoad] = 1'b1;
        if (scene == "store_after_load" && load_in(now - 1, b) && store_in(now, a)) now_reached[SitStoreAfterLoad] = 1'b1;
      end
      "careful_park": begin
        for (int unsigned r = 2; r <= round; r++)
          if (load_in(now - 1, at(r, 2)) && store_in(now, at(r, 1)) && careful_in(now - 1, 0) && careful[0])
            now_reached[SitCarefulPark] = 1'b1;
      end
      "mispredict_after_flush": begin
        // A flush of the last store alone, while careful, after the refetch flush and before the store runs again
        a = at(2, 0);
        b = at(2, 1);
        c = at(2, 2);
        if (a != null && a.presentations == 0 && careful[0] && kills(now, 0, c.seq) && !kills(now, 0, b.seq) &&
            !kills(now, 0, a.seq))
          now_reached[SitMispredictAfterFlush] = 1'b1;
      end
      "mispredict_before_flush": begin
        // The report, a flush of the last store alone, then the refetch flush
        a = at(1, 0);
        if (report_cycle != Never && kills(now, 0, a.seq))
          for (int unsigned f = report_cycle + 1; f < now; f++)
            if (kills(f, 0, at(1, 2).seq) && !kills(f, 0, at(1, 1).seq)) now_reached[SitMispredictBeforeFlush] = 1'b1;
      end
      default: ;
    endcase
    foreach (now_reached[i]) if (now_reached[i]) reached[i] = 1'b1;
  endfunction

  function void forget(int unsigned c);
    load_seen.delete(c);
    store_seen.delete(c);
    commit_seen.delete(c);
    for (int t = 0; t < NumThreads; t++) flush_seen.delete(c * NumThreads + t);
    status_seen.delete(c);
    load_cpl_seen.delete(c);
    late_cpl_seen.delete(c);
    store_cpl_seen.delete(c);
    careful_seen.delete(c);
    read_seen.delete(c);
    write_seen.delete(c);
    write_answer_seen.delete(c);
    fill_seen.delete(c);
    release_seen.delete(c);
  endfunction

  function void require(int unsigned now, bit ok, string what);
    if (!ok) ref_model.error(now, $sformatf("scene %s: %s", scene, what));
  endfunction

  // A port load completed on load_cpl_o in its W, with or without refetch
  function void expect_hit(int unsigned now, tb_op which, bit refetch, string name);
    if (which == null) begin
      require(now, 1'b0, $sformatf("%s never placed", name));
      return;
    end
    require(now, which.completed && !which.late && which.complete_cycle == which.present_cycle + 2 &&
           which.refetch == refetch,
           $sformatf("%s presented in %0d: completed %0d late %0d in %0d refetch %0d, expected on the load port in %0d with refetch %0d",
                     name, which.present_cycle, which.completed, which.late, which.complete_cycle, which.refetch,
                     which.present_cycle + 2, refetch));
  endfunction

  function void expect_store(int unsigned now, tb_op which, bit refetch, string name);
    if (which == null) begin
      require(now, 1'b0, $sformatf("%s never placed", name));
      return;
    end
    require(now, which.completed && which.complete_cycle == which.present_cycle + 2 && which.refetch == refetch,
           $sformatf("%s presented in %0d: completed %0d in %0d refetch %0d, expected refetch %0d",
                     name, which.present_cycle, which.completed, which.complete_cycle, which.refetch, refetch));
  endfunction

  // A load parked in M of a port presentation in p runs again from W+1: read in p+4, late completion in p+5
  function void expect_again(int unsigned now, tb_op which, string name);
    int unsigned p;
    if (which == null) begin
      require(now, 1'b0, $sformatf("%s never placed", name));
      return;
    end
    p = which.present_cycle;
    require(now, status_in(p + 2, which, LoadMiss), $sformatf("%s presented in %0d has no miss status in %0d", name, p, p + 2));
    require(now, read_in(p + 4, which),
           $sformatf("%s parked in %0d: no cache read in %0d, so it did not enter A in %0d", name, p + 1, p + 4, p + 3));
    require(now, which.completed && which.late && which.complete_cycle == p + 5 && !which.refetch,
           $sformatf("%s: completed %0d late %0d in %0d refetch %0d, expected a late completion in %0d without refetch",
                     name, which.completed, which.late, which.complete_cycle, which.refetch, p + 5));
  endfunction

  function void expect_reports(int unsigned now, int unsigned thread, int unsigned count);
    require(now, refetch_reports[thread] == count, $sformatf("thread %0d: %0d refetch reports, expected %0d", thread,
                                                            refetch_reports[thread], count));
  endfunction

  // careful_o of thread 0 high from the report until last, and low in the cycle after
  function void expect_careful(int unsigned now, int unsigned last);
    require(now, careful_in(report_cycle + 1, 0), $sformatf("careful_o[0] low in %0d, the cycle after the report",
                                                          report_cycle + 1));
    require(now, careful_fall == last + 1, $sformatf("careful_o[0] fell in %0d, expected in %0d", careful_fall, last + 1));
  endfunction

  // Check the expected outcome of the scene once its programs have completed
  function void check(int unsigned now);
    tb_op a, b, c;
    int unsigned q;
    if (round == 0) begin
      ref_model.error(now, $sformatf("scene %s ended without a round", scene));
      return;
    end
    case (scene)
      "changed_reading": begin
        a = at(1, 0);
        b = at(1, 1);
        c = at(1, 2);
        expect_hit(now, a, 1'b1, "older load");
        expect_hit(now, b, 1'b0, "younger load");
        require(now, a.result == c.data && b.result == old_x,
               $sformatf("older load returned %h, younger %h, store data %h, x before %h: expected new, then old",
                         a.result, b.result, c.data, old_x));
        expect_reports(now, 1, 1);
        expect_reports(now, 0, 0);
      end
      "snoop_in_m", "snoop_in_w", "snoop_before_m": begin
        a = at(1, 0);
        b = at(1, 1);
        c = at(1, 2);
        expect_hit(now, a, scene == "snoop_in_m", "older load");
        expect_hit(now, b, 1'b0, "younger load");
        if (scene == "snoop_in_m")
          require(now, a.result == c.data && b.result == old_x,
                 $sformatf("older load %h, younger %h, store %h, x before %h: expected new, then old", a.result,
                           b.result, c.data, old_x));
        else if (scene == "snoop_in_w")
          require(now, a.result == old_x && b.result == old_x,
                 $sformatf("older load %h, younger %h, x before %h: expected both old", a.result, b.result, old_x));
        else
          require(now, a.result == c.data && b.result == c.data,
                 $sformatf("older load %h, younger %h, store %h: expected both new", a.result, b.result, c.data));
        expect_reports(now, 0, scene == "snoop_in_m");
        expect_reports(now, 1, 0);
      end
      "fill_in_request", "fill_in_answer": begin
        // The write goes again in Q+2 with no other fill, is answered done and the store is released in Q+4
        q = anchor[1] + 7;
        a = at(1, 0);
        require(now, write_in(q + 2, 0, a.line()) && write_seen[q + 2].word == a.word() && answer_in(q + 3, CacheDone),
               $sformatf("no write of the store in %0d answered done in %0d", q + 2, q + 3));
        require(now, writes == 2, $sformatf("%0d writes, expected 2", writes));
        require(now, fills == 1, $sformatf("%0d fills, expected only the placed one", fills));
        require(now, release_seen.exists(q + 4) && release_seen[q + 4].stores == 1,
               $sformatf("store not released on release_o in %0d", q + 4));
        expect_store(now, a, 1'b0, "store");
        expect_reports(now, 0, 0);
      end
      "double_refetch": begin
        expect_hit(now, at(1, 2), 1'b0, "load of round 1");
        expect_store(now, at(1, 1), 1'b1, "partial store of round 1");
        expect_store(now, at(1, 0), 1'b1, "store of round 1");
        expect_store(now, at(2, 0), 1'b0, "store of round 2");
        expect_hit(now, at(2, 2), 1'b0, "load of round 2");
        require(now, at(2, 2) != null && at(2, 0) != null && at(2, 2).result == at(2, 0).data,
               "load of round 2 did not forward the older store");
        expect_store(now, at(2, 1), 1'b1, "partial store of round 2");
        expect_store(now, at(3, 1), 1'b0, "partial store of round 3");
        require(now, refetch_reports[0] <= 3, $sformatf("%0d refetch reports, at most 3 expected", refetch_reports[0]));
        $display("[lsu_tb] scene %s: %0d refetch reports in %0d rounds", scene, refetch_reports[0], round);
      end
      "fence_answer_in_m", "fence_pass_in_m": begin
        expect_again(now, at(1, 2), "load after the fence");
        expect_reports(now, 0, 0);
      end
      "careful_load_in_m": begin
        expect_hit(now, at(1, 0), 1'b1, "older load of round 1");
        expect_hit(now, at(2, 0), 1'b0, "older load in careful mode");
        expect_again(now, at(2, 1), "younger load in careful mode");
        expect_reports(now, 1, 1);
      end
      "store_before_load", "store_with_load", "store_after_load": begin
        a = at(1, 0);
        b = at(1, 1);
        expect_hit(now, b, 1'b0, "load");
        expect_store(now, a, scene == "store_after_load", "store");
        if (scene == "store_after_load")
          require(now, b.result == old_x, $sformatf("load returned %h, store data %h, x before %h: expected the cache data",
                                                  b.result, a.data, old_x));
        else
          require(now, b.result == a.data, $sformatf("load returned %h, store data %h, x before %h: expected the store data",
                                                     b.result, a.data, old_x));
        expect_reports(now, 0, scene == "store_after_load");
      end
      "careful_park": begin
        expect_store(now, at(1, 1), 1'b1, "store of round 1");
        a = at(2, 1);
        b = at(2, 2);
        expect_store(now, a, 1'b0, "store of round 2");
        require(now, b != null && status_in(b.present_cycle + 2, b, LoadMiss),
               "younger load of round 2 did not park");
        require(now, b != null && a != null && b.completed && b.late && b.complete_cycle > a.complete_cycle &&
               b.result == a.data && b.read_cycle <= a.perform_cycle + 1,
               "younger load of round 2 did not complete after the store with its data forwarded");
        expect_reports(now, 0, 1);
      end
      "mispredict_after_flush", "mispredict_before_flush": begin
        // Careful from the report until the first store of the next round completes its search
        a = op(0);
        expect_store(now, at(1, 0), 1'b1, "first store of round 1");
        require(now, a.completed && !a.refetch, "first store did not complete without refetch");
        expect_careful(now, a.complete_cycle);
        expect_reports(now, 0, 1);
      end
      default: ;
    endcase
    foreach (wanted[i])
      if (!reached[wanted[i]])
        ref_model.error(now, $sformatf("scene %s did not reach its situation %s", scene, wanted[i].name()));
    $display("[lsu_tb] scene %s done at cycle %0d, %0d rounds", scene, now, round);
  endfunction

  // End the scene that has completed and start the next one
  function void next(int unsigned now);
    check(now);
    scene_index++;
    if (scene_index >= scenes.size()) finished = 1'b1;
    else start(now);
  endfunction
endclass
