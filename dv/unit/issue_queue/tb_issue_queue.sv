// Issue queue unit testbench

`timescale 1ns / 1ps

module tb_issue_queue_core
  import ysmt_pkg::*;
#(
    parameter queue_e Queue = QueueIq0
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int Entries = (Queue == QueueMq) ? MqEntries
                         : (Queue == QueueIq1) ? Iq1Entries
                         : (Queue == QueueFq) ? FqEntries : Iq0Entries;
  localparam int NumPorts = (Queue == QueueFq) ? 1 : 2;
  localparam int Threads = NumThreads;
  localparam int RandomCycles = 4000;
  localparam int DrainLimit = 2000;
  localparam int WindowLimit = 200;
  localparam int MaxReport = 10;
  // Tags from here up stand for committed registers: always ready, never destinations
  localparam int ArchTagBase = 200;

  // Named seeds, one test each
  int unsigned seeds[5] = '{32'd1, 32'd7, 32'd42, 32'd4242, 32'd20261220};

  // Model of one queue entry
  typedef struct {
    int         thread;
    int         age;
    port_e      port;
    uop_class_e uop_class;
    insn_t      insn;
    xlen_t      pc;
    xlen_t      pred_npc;
    sq_idx_t    sq_idx;
    reg_class_e src1_class;
    preg_t      src1;
    bit         ready1;
    reg_class_e src2_class;
    preg_t      src2;
    bit         ready2;
    reg_class_e dst_class;
    preg_t      dst;
    bit         issued;
    bit         kill;
    int         ready_cycle;
  } op_t;

  // Pending wakeup outside the queue (delayed own wakeups and other producers)
  typedef struct {
    int         thread;
    int         age;
    int         due;
    int         bus;
    reg_class_e rclass;
    preg_t      tag;
  } pend_t;

  // Register tag in flight for its thread
  typedef struct {
    int         thread;
    int         age;
    reg_class_e rclass;
    preg_t      tag;
  } tag_ref_t;

  logic rst_ni = 1'b0;

  dispatch_t dispatch;
  rob_alloc_t rob_alloc;
  wakeup_t [NumWakeupBuses-1:0] wakeup;
  flush_t [NumThreads-1:0] flush;
  logic [NumThreads-1:0] div_idle;
  issue_t [NumPorts-1:0] select;
  wakeup_t [NumPorts-1:0] wake;
  logic [NumPorts-1:0][QueueCountW-1:0] port_load;
  logic [NumThreads-1:0][QueueCountW-1:0] thread_count;
  logic [QueueCountW-1:0] free;

  ysmt_issue_queue #(
      .Queue  (Queue),
      .Entries(Entries)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .dispatch_i    (dispatch),
      .rob_alloc_i   (rob_alloc),
      .wakeup_i      (wakeup),
      .flush_i       (flush),
      .div_idle_i    (div_idle),
      .poison_mask_i ('0),
      .select_o      (select),
      .wake_o        (wake),
      .port_load_o   (port_load),
      .thread_count_o(thread_count),
      .free_o        (free)
  );


  // Test state
  int unsigned rng;
  int cycle;
  int errors;
  int reported;
  op_t ents[$];
  pend_t pend[$];
  tag_ref_t live_tags[$];
  tag_ref_t done_tags[$];
  bit tag_ready[2][256];
  bit tag_alloc[2][256];
  int next_age[NumThreads];
  int pointer[NumPorts];
  bit divide_issued[NumThreads];
  int divider_busy_from[NumThreads];
  int divider_busy_until[NumThreads];
  int div_bus_taken[int];
  int wait_cycles[NumPorts][NumThreads];
  int flush_age[NumThreads];

  // Per-cycle decisions
  int winner[NumPorts];
  bit winner_live[NumPorts];
  op_t new_ops[$];
  pend_t ext_ops[$];
  bit bus_used[NumWakeupBuses];

  // Statistics
  int stat_issued;
  int stat_back_to_back;
  int stat_killed;
  int stat_flushes;
  int stat_full;
  int stat_dispatched;
  int stat_max_wait;
  int stat_divides;
  int stat_reset_dropped;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int n);
    return int'(next_random() % n);
  endfunction

  function automatic int cls(reg_class_e c);
    return (c == RegFp) ? 1 : 0;
  endfunction

  function automatic void report(string what);
    errors++;
    if (reported < MaxReport) begin
      reported++;
      $display("  MISMATCH cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int bus_of_port(port_e port, uop_class_e uop_class);
    case (port)
      PortAlu0:  return BusAlu0;
      PortAluBr: return BusAluBr;
      PortAlu1:  return BusAlu1;
      PortMdu:   return (uop_class == UopDiv) ? BusDiv : BusMul;
      PortLoad:  return BusLoad;
      PortFp:    return BusFp;
      default:   return -1;
    endcase
  endfunction

  function automatic int latency_of_port(port_e port);
    case (port)
      PortMdu:  return WakeDelayMul;
      PortLoad: return WakeDelayLoad;
      PortFp:   return WakeDelayFp;
      default:  return WakeDelayAlu;
    endcase
  endfunction

  function automatic bit bus_owned(int bus);
    for (int p = 0; p < NumPorts; p++) begin
      port_e port = port_e'(int'(queue_first_port(Queue)) + p);
      if (bus_of_port(port, UopAlu) == bus) return 1'b1;
      if (port == PortMdu && bus == BusDiv) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit killed(int thread, int age);
    return flush[thread].valid && age >= flush_age[thread];
  endfunction

  // Eligibility from the rules: valid, not issued, both sources ready, divider free
  function automatic bit eligible(op_t op, int p);
    port_e port = port_e'(int'(queue_first_port(Queue)) + p);
    if (op.issued || !op.ready1 || !op.ready2 || op.port != port) return 1'b0;
    if (op.uop_class == UopDiv && (!div_idle[op.thread] || divide_issued[op.thread])) return 1'b0;
    return 1'b1;
  endfunction

  // Oldest ready per thread, then the first thread from the port pointer
  function automatic void predict_select();
    for (int p = 0; p < NumPorts; p++) begin
      int oldest[NumThreads];
      foreach (oldest[t]) oldest[t] = -1;
      foreach (ents[i]) begin
        if (eligible(ents[i], p)) begin
          int t = ents[i].thread;
          if (oldest[t] < 0 || ents[i].age < ents[oldest[t]].age) oldest[t] = i;
        end
      end
      winner[p] = -1;
      for (int k = 0; k < Threads; k++) begin
        int t = (pointer[p] + k) % Threads;
        if (winner[p] < 0 && oldest[t] >= 0) winner[p] = oldest[t];
      end
      winner_live[p] = winner[p] >= 0 && !killed(ents[winner[p]].thread, ents[winner[p]].age);
      // Track the progress bound per thread
      for (int t = 0; t < Threads; t++) begin
        if (oldest[t] >= 0 && !(winner[p] >= 0 && ents[winner[p]].thread == t)) begin
          wait_cycles[p][t]++;
          if (wait_cycles[p][t] > stat_max_wait) stat_max_wait = wait_cycles[p][t];
          if (wait_cycles[p][t] >= Threads) begin
            report(
                $sformatf(
                "port %0d thread %0d waited %0d cycles with a ready entry", p, t, wait_cycles[p][t]
                ));
          end
        end else begin
          wait_cycles[p][t] = 0;
        end
      end
    end
  endfunction

  // Choose flushes for this cycle
  function automatic void choose_flushes(bit allow);
    for (int t = 0; t < Threads; t++) begin
      flush[t] = '0;
      if (allow && pick(40) == 0) begin
        int oldest = next_age[t];
        int boundary;
        foreach (ents[i]) if (ents[i].thread == t && ents[i].age < oldest) oldest = ents[i].age;
        foreach (pend[i]) if (pend[i].thread == t && pend[i].age < oldest) oldest = pend[i].age;
        if (pick(4) == 0) begin
          boundary = oldest;
          flush[t].all = 1'b1;
        end else begin
          boundary = oldest + pick(next_age[t] - oldest + 1);
        end
        flush[t].valid = 1'b1;
        flush[t].boundary = seq_t'(boundary);
        flush_age[t] = boundary;
        stat_flushes++;
      end
    end
  endfunction

  // Divider idle per thread
  function automatic void drive_div_idle();
    for (int t = 0; t < Threads; t++) begin
      div_idle[t] = cycle < divider_busy_from[t] || cycle > divider_busy_until[t];
    end
  endfunction

  // Alternate phases of fast and slow producers so that the queue also fills
  function automatic bit slow_phase();
    return (cycle / 300) % 2 == 1;
  endfunction

  function automatic bit window_ok(int t);
    int oldest = next_age[t];
    foreach (ents[i]) if (ents[i].thread == t && ents[i].age < oldest) oldest = ents[i].age;
    foreach (pend[i]) if (pend[i].thread == t && pend[i].age < oldest) oldest = pend[i].age;
    foreach (live_tags[i]) begin
      if (live_tags[i].thread == t && live_tags[i].age < oldest) oldest = live_tags[i].age;
    end
    return next_age[t] - oldest < WindowLimit;
  endfunction

  // Pick a free destination tag, or none when the pool is short
  function automatic bit alloc_tag(reg_class_e rclass, output preg_t tag);
    for (int tries = 0; tries < 16; tries++) begin
      int candidate = 1 + pick(ArchTagBase - 1);
      if (!tag_alloc[cls(rclass)][candidate]) begin
        tag = preg_t'(candidate);
        tag_alloc[cls(rclass)][candidate] = 1'b1;
        tag_ready[cls(rclass)][candidate] = 1'b0;
        return 1'b1;
      end
    end
    tag = '0;
    return 1'b0;
  endfunction

  // Pick a source: an in-flight producer of the thread, a ready register or none
  function automatic void pick_source(int t, bit none_ok, output reg_class_e rclass,
                                      output preg_t tag);
    int choice = pick(10);
    if (none_ok && choice == 0) begin
      rclass = RegNone;
      tag = '0;
      return;
    end
    if (choice < 7) begin
      tag_ref_t own[$];
      int k;
      foreach (live_tags[i]) if (live_tags[i].thread == t) own.push_back(live_tags[i]);
      if (own.size() > 0) begin
        k = own.size() - 1 - pick(own.size() > 6 ? 6 : own.size());
        rclass = own[k].rclass;
        tag = own[k].tag;
        return;
      end
    end
    rclass = pick(3) == 0 ? RegFp : RegInt;
    tag = preg_t'(pick(8) == 0 ? 0 : ArchTagBase + pick(256 - ArchTagBase));
  endfunction

  // Build a micro-op bound to a port of this queue
  function automatic op_t make_op(int t, port_e port);
    op_t op;
    op.thread = t;
    op.age = next_age[t];
    op.port = port;
    op.insn = insn_t'(next_random());
    op.pc = {next_random(), next_random()};
    op.pred_npc = {next_random(), next_random()};
    op.sq_idx = sq_idx_t'(next_random());
    op.issued = 1'b0;
    op.kill = 1'b0;
    op.ready_cycle = -1;
    case (port)
      PortAluBr: op.uop_class = UopBranch;
      PortMdu:   op.uop_class = pick(4) == 0 ? UopDiv : UopMul;
      PortLoad:  op.uop_class = UopLoad;
      PortStore: op.uop_class = UopStore;
      PortFp:    op.uop_class = UopFp;
      default:   op.uop_class = UopAlu;
    endcase
    pick_source(t, 1'b1, op.src1_class, op.src1);
    pick_source(t, op.uop_class != UopStore, op.src2_class, op.src2);
    op.dst_class = RegNone;
    op.dst = '0;
    if (op.uop_class != UopStore && !(op.uop_class == UopBranch && pick(2) == 0)) begin
      reg_class_e want = (op.uop_class inside {UopLoad, UopFp} && pick(2) == 0) ? RegFp : RegInt;
      if (alloc_tag(want, op.dst)) op.dst_class = want;
    end
    return op;
  endfunction

  // Register a new producer tag for later release
  function automatic void track_tag(int t, int age, reg_class_e rclass, preg_t tag);
    tag_ref_t ref_entry;
    if (rclass == RegNone) return;
    ref_entry.thread = t;
    ref_entry.age = age;
    ref_entry.rclass = rclass;
    ref_entry.tag = tag;
    live_tags.push_back(ref_entry);
  endfunction

  // Build this cycle's dispatch group
  function automatic void choose_dispatch(bit allow);
    int t;
    int room;
    int size;
    new_ops.delete();
    ext_ops.delete();
    dispatch  = '0;
    rob_alloc = '0;
    if (!allow || pick(8) == 0) return;
    t = pick(Threads);
    if (flush[t].valid || !window_ok(t)) return;
    room = Entries - ents.size();
    if (room == 0) stat_full++;
    size = 1 + pick(Width);
    dispatch.thread = thread_t'(t);
    for (int slot = 0; slot < size; slot++) begin
      bit here = pick(10) < 8;
      port_e port;
      if (here) begin
        if (room == 0) break;
        port = port_e'(int'(queue_first_port(Queue)) + pick(NumPorts));
      end else begin
        do port = port_e'(pick(8)); while (port_queue(port) == Queue && port != PortNone);
      end
      dispatch.valid = 1'b1;
      dispatch.slot[slot].valid = 1'b1;
      dispatch.slot[slot].port = port;
      rob_alloc.seq[slot] = seq_t'(next_age[t]);
      rob_alloc.rob_idx[slot] = rob_idx_t'(next_age[t] * 5 + t);
      if (here) begin
        op_t op = make_op(t, port);
        room--;
        new_ops.push_back(op);
        dispatch.slot[slot].uop_class = op.uop_class;
        dispatch.slot[slot].insn = op.insn;
        dispatch.slot[slot].pc = op.pc;
        dispatch.slot[slot].pred_npc = op.pred_npc;
        dispatch.slot[slot].sq_idx = op.sq_idx;
        dispatch.slot[slot].src1_class = op.src1_class;
        dispatch.slot[slot].src1 = op.src1;
        dispatch.slot[slot].src2_class = op.src2_class;
        dispatch.slot[slot].src2 = op.src2;
        dispatch.slot[slot].dst_class = op.dst_class;
        dispatch.slot[slot].dst = op.dst;
        track_tag(t, op.age, op.dst_class, op.dst);
      end else begin
        pend_t ext;
        ext.thread = t;
        ext.age = next_age[t];
        ext.due = cycle + 1 + pick(slow_phase() ? 80 : 20);
        ext.bus = -1;
        ext.rclass = RegNone;
        ext.tag = '0;
        dispatch.slot[slot].uop_class = UopNone;
        dispatch.slot[slot].insn = insn_t'(next_random());
        dispatch.slot[slot].src1_class = RegInt;
        dispatch.slot[slot].src1 = preg_t'(next_random());
        if (port != PortStore && port != PortNone) begin
          reg_class_e want = pick(3) == 0 ? RegFp : RegInt;
          if (alloc_tag(want, ext.tag)) ext.rclass = want;
        end
        dispatch.slot[slot].dst_class = ext.rclass;
        dispatch.slot[slot].dst = ext.tag;
        track_tag(t, ext.age, ext.rclass, ext.tag);
        ext_ops.push_back(ext);
      end
      next_age[t]++;
    end
    if (!dispatch.valid) dispatch = '0;
  endfunction

  // Drive this cycle's buses: own zero-latency wakeups, then due delayed ones
  function automatic void drive_buses();
    wakeup = '0;
    foreach (bus_used[b]) bus_used[b] = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (winner_live[p]) begin
        op_t op = ents[winner[p]];
        if (op.dst_class != RegNone && op.uop_class != UopDiv && latency_of_port(
                op.port
            ) == 0) begin
          int b = bus_of_port(op.port, op.uop_class);
          wakeup[b].valid = 1'b1;
          wakeup[b].rclass = op.dst_class;
          wakeup[b].tag = op.dst;
          wakeup[b].thread = thread_t'(op.thread);
          wakeup[b].seq = seq_t'(op.age);
          bus_used[b] = 1'b1;
        end
      end
    end
    foreach (pend[i]) begin
      if (pend[i].due <= cycle && !killed(pend[i].thread, pend[i].age)) begin
        int b = pend[i].bus;
        if (b < 0) begin
          for (int k = 0; k < NumWakeupBuses; k++) begin
            if (b < 0 && !bus_used[k] && !bus_owned(k)) b = k;
          end
        end
        if (b >= 0 && !bus_used[b]) begin
          wakeup[b].valid = 1'b1;
          wakeup[b].rclass = pend[i].rclass;
          wakeup[b].tag = pend[i].tag;
          wakeup[b].thread = thread_t'(pend[i].thread);
          wakeup[b].seq = seq_t'(pend[i].age);
          bus_used[b] = 1'b1;
          pend[i].due = -1;
        end else if (pend[i].bus >= 0) begin
          report($sformatf("own delayed wakeup lost its bus %0d", pend[i].bus));
        end
      end
    end
  endfunction

  function automatic bit bus_hit(reg_class_e rclass, preg_t tag);
    for (int b = 0; b < NumWakeupBuses; b++) begin
      if (wakeup[b].valid && wakeup[b].rclass == rclass && wakeup[b].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit source_ready(reg_class_e rclass, preg_t tag);
    if (rclass == RegNone) return 1'b1;
    return tag_ready[cls(rclass)][tag] || bus_hit(rclass, tag);
  endfunction

  // Fill in source ready bits as rename would, with the same-cycle bypass
  function automatic void drive_dispatch_ready();
    int k = 0;
    for (int slot = 0; slot < Width; slot++) begin
      if (dispatch.slot[slot].valid && port_queue(
              dispatch.slot[slot].port
          ) == Queue && dispatch.slot[slot].port != PortNone) begin
        new_ops[k].ready1 = source_ready(new_ops[k].src1_class, new_ops[k].src1);
        new_ops[k].ready2 = source_ready(new_ops[k].src2_class, new_ops[k].src2);
        dispatch.slot[slot].src1_ready = new_ops[k].ready1;
        dispatch.slot[slot].src2_ready = new_ops[k].ready2;
        k++;
      end
    end
  endfunction

  // Compare the selected micro-ops with the prediction
  function automatic void check_select();
    for (int p = 0; p < NumPorts; p++) begin
      if (select[p].valid !== winner_live[p]) begin
        report($sformatf(
               "port %0d select valid expected %0b seen %0b", p, winner_live[p], select[p].valid));
      end else if (winner_live[p]) begin
        op_t op = ents[winner[p]];
        bit  fixed = op.dst_class != RegNone && op.uop_class != UopDiv;
        if (select[p].uop.thread != thread_t'(op.thread) || select[p].uop.seq != seq_t'(op.age)
            || select[p].uop.rob_idx != rob_idx_t'(op.age * 5 + op.thread)
            || select[p].uop.insn != op.insn || select[p].uop.uop_class != op.uop_class
            || select[p].uop.src1_class != op.src1_class || select[p].uop.src1 != op.src1
            || select[p].uop.src2_class != op.src2_class || select[p].uop.src2 != op.src2
            || select[p].uop.dst_class != op.dst_class || select[p].uop.dst != op.dst
            || (Queue == QueueIq0 && (select[p].uop.pc != op.pc
                                      || select[p].uop.pred_npc != op.pred_npc))
            || (Queue == QueueMq && select[p].uop.sq_idx != op.sq_idx)) begin
          report($sformatf(
                 "port %0d expected thread %0d seq %0d seen thread %0d seq %0d",
                 p,
                 op.thread,
                 seq_t'(op.age),
                 select[p].uop.thread,
                 select[p].uop.seq
                 ));
        end
        if (wake[p].valid !== fixed || (fixed && (wake[p].tag != op.dst
                                                  || wake[p].rclass != op.dst_class
                                                  || wake[p].poison != '0))) begin
          report($sformatf(
                 "port %0d wake expected %0b tag %0d seen %0b tag %0d",
                 p,
                 fixed,
                 op.dst,
                 wake[p].valid,
                 wake[p].tag
                 ));
        end
      end else if (wake[p].valid) begin
        report($sformatf("port %0d wake without an issue", p));
      end
    end
  endfunction

  // Release a producer tag once nothing in the queue names it
  function automatic void release_tags();
    tag_ref_t keep_list[$];
    foreach (done_tags[i]) begin
      bit named = 1'b0;
      foreach (ents[j]) begin
        if ((ents[j].src1_class == done_tags[i].rclass && ents[j].src1 == done_tags[i].tag)
            || (ents[j].src2_class == done_tags[i].rclass
                && ents[j].src2 == done_tags[i].tag)) begin
          named = 1'b1;
        end
      end
      if (named) keep_list.push_back(done_tags[i]);
      else begin
        tag_alloc[cls(done_tags[i].rclass)][done_tags[i].tag] = 1'b0;
        tag_ready[cls(done_tags[i].rclass)][done_tags[i].tag] = 1'b1;
      end
    end
    done_tags = keep_list;
  endfunction

  function automatic void retire_tag(reg_class_e rclass, preg_t tag);
    tag_ref_t keep_list[$];
    foreach (live_tags[i]) begin
      if (live_tags[i].rclass == rclass && live_tags[i].tag == tag) begin
        done_tags.push_back(live_tags[i]);
      end else begin
        keep_list.push_back(live_tags[i]);
      end
    end
    live_tags = keep_list;
  endfunction

  // Advance the model past the clock edge
  function automatic void update_model();
    op_t kept[$];
    pend_t pend_kept[$];

    // Grants: mark issued, move pointers, schedule delayed wakeups
    for (int p = 0; p < NumPorts; p++) begin
      if (winner[p] >= 0) begin
        op_t op = ents[winner[p]];
        pointer[p] = (op.thread + 1) % Threads;
        if (winner_live[p]) begin
          stat_issued++;
          if (op.ready_cycle == cycle - 1) stat_back_to_back++;
          if (op.dst_class != RegNone) begin
            int lat = latency_of_port(op.port);
            if (op.uop_class == UopDiv) begin
              int done = cycle + 3 + pick(10);
              while (div_bus_taken.exists(done + 1)) done++;
              div_bus_taken[done+1] = 1;
              divider_busy_from[op.thread] = cycle + 2;
              divider_busy_until[op.thread] = done;
              stat_divides++;
              pend.push_back('{op.thread, op.age, done + 1, BusDiv, op.dst_class, op.dst});
            end else if (lat > 0) begin
              pend.push_back('{op.thread, op.age, cycle + lat, bus_of_port(op.port, op.uop_class),
                             op.dst_class, op.dst});
            end
          end else if (op.uop_class == UopDiv) begin
            divider_busy_from[op.thread]  = cycle + 2;
            divider_busy_until[op.thread] = cycle + 3;
          end
        end
        ents[winner[p]].issued = 1'b1;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      divide_issued[t] = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (winner_live[p] && ents[winner[p]].uop_class == UopDiv && ents[winner[p]].thread == t)
          divide_issued[t] = 1'b1;
      end
    end

    // Entries: release the previously issued, drop the killed, wake the rest
    foreach (ents[i]) begin
      op_t op = ents[i];
      bit  was_issued = 1'b0;
      for (int p = 0; p < NumPorts; p++) if (winner[p] == i) was_issued = 1'b1;
      if (op.issued && !was_issued) continue;
      if (killed(op.thread, op.age)) begin
        stat_killed++;
        continue;
      end
      if (!op.ready1 && bus_hit(op.src1_class, op.src1)) begin
        op.ready1 = 1'b1;
        op.ready_cycle = cycle;
      end
      if (!op.ready2 && bus_hit(op.src2_class, op.src2)) begin
        op.ready2 = 1'b1;
        op.ready_cycle = cycle;
      end
      kept.push_back(op);
    end
    ents = kept;

    // Pending wakeups: drop the delivered and the killed
    foreach (pend[i]) begin
      if (pend[i].due < 0) continue;
      if (killed(pend[i].thread, pend[i].age)) begin
        if (pend[i].rclass != RegNone) retire_tag(pend[i].rclass, pend[i].tag);
        continue;
      end
      pend_kept.push_back(pend[i]);
    end
    pend = pend_kept;

    // Busy model: buses mark tags ready
    for (int b = 0; b < NumWakeupBuses; b++) begin
      if (wakeup[b].valid) begin
        tag_ready[cls(wakeup[b].rclass)][wakeup[b].tag] = 1'b1;
        retire_tag(wakeup[b].rclass, wakeup[b].tag);
      end
    end

    // New entries and other producers
    foreach (new_ops[i]) begin
      ents.push_back(new_ops[i]);
      stat_dispatched++;
    end
    foreach (ext_ops[i]) begin
      if (ext_ops[i].rclass != RegNone) pend.push_back(ext_ops[i]);
    end

    // Flushes rewind the thread
    for (int t = 0; t < Threads; t++) begin
      if (flush[t].valid) begin
        tag_ref_t keep_list[$];
        foreach (live_tags[i]) begin
          if (live_tags[i].thread == t && live_tags[i].age >= flush_age[t]) begin
            done_tags.push_back(live_tags[i]);
          end else begin
            keep_list.push_back(live_tags[i]);
          end
        end
        live_tags   = keep_list;
        next_age[t] = flush_age[t];
      end
    end
    release_tags();
  endfunction

  // Registered occupancy must match the model after each edge
  function automatic void check_counts();
    int per_thread[NumThreads];
    int per_port  [  NumPorts];
    foreach (per_thread[t]) per_thread[t] = 0;
    foreach (per_port[p]) per_port[p] = 0;
    foreach (ents[i]) begin
      per_thread[ents[i].thread]++;
      if (!ents[i].issued) per_port[int'(ents[i].port)-int'(queue_first_port(Queue))]++;
    end
    if (int'(free) != Entries - ents.size()) begin
      report($sformatf("free expected %0d seen %0d", Entries - ents.size(), free));
    end
    for (int t = 0; t < Threads; t++) begin
      if (int'(thread_count[t]) != per_thread[t]) begin
        report($sformatf("thread %0d count expected %0d seen %0d", t, per_thread[t], thread_count[t]
               ));
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (int'(port_load[p]) != per_port[p]) begin
        report($sformatf("port %0d load expected %0d seen %0d", p, per_port[p], port_load[p]));
      end
    end
  endfunction

  // Clear the model as a reset does
  function automatic void reset_model();
    ents.delete();
    pend.delete();
    live_tags.delete();
    done_tags.delete();
    div_bus_taken.delete();
    for (int c = 0; c < 2; c++) begin
      for (int tag = 0; tag < 256; tag++) begin
        tag_ready[c][tag] = 1'b1;
        tag_alloc[c][tag] = 1'b0;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      next_age[t] = 0;
      divide_issued[t] = 1'b0;
      divider_busy_from[t] = -1;
      divider_busy_until[t] = -1;
      flush_age[t] = 0;
    end
    foreach (pointer[p]) pointer[p] = 0;
    foreach (wait_cycles[p, t]) wait_cycles[p][t] = 0;
  endfunction

  // One clock cycle of traffic, entered just after a falling edge
  task automatic run_cycle(bit traffic);
    choose_flushes(traffic);
    drive_div_idle();
    predict_select();
    choose_dispatch(traffic);
    drive_buses();
    drive_dispatch_ready();
    #1;
    check_select();
    @(posedge clk);
    update_model();
    #1;
    check_counts();
    cycle++;
    @(negedge clk);
  endtask

  // Reset the queue asynchronously in the middle of a cycle
  task automatic apply_reset();
    #2 rst_ni = 1'b0;
    #1;
    if (free != QueueCountW'(Entries) || select[0].valid || wake[0].valid) begin
      report("queue not empty in reset");
    end
    dispatch = '0;
    flush = '0;
    wakeup = '0;
    foreach (ents[i]) if (!ents[i].issued) stat_reset_dropped++;
    reset_model();
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    #1;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    done = 1'b0;
    dispatch = '0;
    rob_alloc = '0;
    wakeup = '0;
    flush = '0;
    div_idle = '1;
    cycle = 0;
    wait (start);
    $display("issue queue %0d: %0d entries, %0d ports, %0d threads", Queue, Entries, NumPorts,
             Threads);
    @(negedge clk);
    foreach (seeds[s]) begin
      int drained;
      int reset_at;
      rng = seeds[s];
      errors = 0;
      reported = 0;
      stat_issued = 0;
      stat_back_to_back = 0;
      stat_killed = 0;
      stat_flushes = 0;
      stat_full = 0;
      stat_dispatched = 0;
      stat_max_wait = 0;
      stat_divides = 0;
      apply_reset();
      stat_reset_dropped = 0;
      reset_at = RandomCycles / 4 + pick(RandomCycles / 2);
      for (int c = 0; c < RandomCycles; c++) begin
        if (c == reset_at) apply_reset();
        run_cycle(1'b1);
        if (c % 1000 == 999) begin
          $display("  seed %0d: %0d cycles, %0d issued, %0d errors", seeds[s], c + 1, stat_issued,
                   errors);
        end
      end
      drained = 0;
      while ((ents.size() > 0 || pend.size() > 0) && drained < DrainLimit) begin
        run_cycle(1'b0);
        drained++;
      end
      if (ents.size() > 0) begin
        report($sformatf("%0d entries never issued", ents.size()));
        foreach (ents[i]) begin
          $display(
              "    stuck: thread %0d age %0d port %0d s1 %0d/%0d r%0b (ready %0b alloc %0b) s2 %0d/%0d r%0b (ready %0b alloc %0b) iss %0b",
              ents[i].thread, ents[i].age, ents[i].port, ents[i].src1_class, ents[i].src1,
              ents[i].ready1, tag_ready[cls(ents[i].src1_class)][ents[i].src1], tag_alloc[cls(
              ents[i].src1_class)][ents[i].src1], ents[i].src2_class, ents[i].src2, ents[i].ready2,
              tag_ready[cls(ents[i].src2_class)][ents[i].src2], tag_alloc[cls(ents[i].src2_class
              )][ents[i].src2], ents[i].issued);
        end
        foreach (live_tags[i])
        $display(
            "    pending producer: thread %0d age %0d %0d/%0d",
            live_tags[i].thread,
            live_tags[i].age,
            live_tags[i].rclass,
            live_tags[i].tag
        );
      end
      if (free != QueueCountW'(Entries)) report($sformatf("free %0d after drain", free));
      if (stat_dispatched != stat_issued + stat_killed + stat_reset_dropped) begin
        report($sformatf(
               "dispatched %0d but issued %0d, killed %0d, dropped by reset %0d",
               stat_dispatched,
               stat_issued,
               stat_killed,
               stat_reset_dropped
               ));
      end
      if (stat_back_to_back == 0) report("no back-to-back issue seen");
      if (stat_flushes == 0 || stat_killed == 0) report("no flush traffic seen");
      if (stat_full == 0) report("queue never filled");
      if (Queue == QueueIq1 && stat_divides == 0) report("no divide issued");
      $display(
          "  seed %0d: dispatched %0d issued %0d killed %0d flushes %0d back-to-back %0d full %0d max wait %0d: %s",
          seeds[s], stat_dispatched, stat_issued, stat_killed, stat_flushes, stat_back_to_back,
          stat_full, stat_max_wait, errors == 0 ? "PASS" : "FAIL");
      if (errors == 0) passed++;
      else failed++;
    end
    $display("  queue %0d: %0d passed, %0d failed", Queue, passed, failed);
    rst_ni = 1'b0;
    done   = 1'b1;
  end

endmodule

module tb_issue_queue;
  import ysmt_pkg::*;

  localparam int NumConfigs = NumQueues;

  logic clk = 1'b0;
  logic [NumConfigs-1:0] start = '0;
  logic [NumConfigs-1:0] done;
  int passed[NumConfigs];
  int failed[NumConfigs];

  always #5 clk = ~clk;

  // One core per queue configuration
  for (genvar queue = 0; queue < NumConfigs; queue++) begin : gen_queue
    tb_issue_queue_core #(
        .Queue(queue_e'(queue))
    ) u_core (
        .clk   (clk),
        .start (start[queue]),
        .done  (done[queue]),
        .passed(passed[queue]),
        .failed(failed[queue])
    );
  end

  // Run the configurations one after another
  initial begin
    int total_passed = 0;
    int total_failed = 0;
    for (int queue = 0; queue < NumConfigs; queue++) begin
      #1 start[queue] = 1'b1;
      wait (done[queue]);
      total_passed += passed[queue];
      total_failed += failed[queue];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
