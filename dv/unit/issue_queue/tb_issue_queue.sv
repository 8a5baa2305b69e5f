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
  // Status of a load is applied this many cycles after its select (S+5)
  localparam int ApplyDelay = LoadStatusDelay + 2;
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
    poison_t    poison1;
    reg_class_e src2_class;
    preg_t      src2;
    bit         ready2;
    poison_t    poison2;
    reg_class_e dst_class;
    preg_t      dst;
    bit         issued;
    bit         kill;
    int         ready_cycle;
    int         select_cycle;
    bit         returned;
    bit         conflicted;
  } op_t;

  // Pending wakeup outside the queue (delayed own wakeups and other producers)
  // An own delayed wakeup is fixed to its bus; other producers slip when their bus is taken.
  typedef struct {
    int         thread;
    int         age;
    int         due;
    int         bus;
    reg_class_e rclass;
    preg_t      tag;
    bit         fixed;
    poison_t    poison;
  } pend_t;

  // Load between its select or wakeup and the cycle its status is applied
  typedef struct {
    int         thread;
    int         age;
    int         apply_cycle;
    poison_t    load_bit;
    poison_t    poison;
    bit         own;
    reg_class_e rclass;
    preg_t      tag;
  } load_rec_t;

  // Register tag in flight for its thread
  typedef struct {
    int         thread;
    int         age;
    reg_class_e rclass;
    preg_t      tag;
  } tag_ref_t;

  logic rst_ni = 1'b1;

  // Drop reset at time zero. An asynchronous reset acts on its edge in simulation, so a reset
  // that started low would leave the random initial state in place until the first clock edge.
  initial rst_ni = 1'b0;

  dispatch_t dispatch;
  rob_alloc_t rob_alloc;
  wakeup_t [NumWakeupBuses-1:0] wakeup;
  flush_t [NumThreads-1:0] flush;
  logic [NumThreads-1:0] div_idle;
  replay_apply_t apply;
  poison_t [NumThreads-1:0] poison_mask;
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
      .poison_mask_i (poison_mask),
      .replay_apply_i(apply),
      .select_o      (select),
      .wake_o        (wake),
      .port_load_o   (port_load),
      .thread_count_o(thread_count),
      .free_o        (free)
  );


  // Test state
  int unsigned rng;
  int unsigned seed;
  int cycle;
  int errors;
  op_t ents[$];
  pend_t pend[$];
  tag_ref_t live_tags[$];
  tag_ref_t done_tags[$];
  bit tag_ready[2][256];
  poison_t tag_poison[2][256];
  bit tag_alloc[2][256];
  int next_age[NumThreads];
  int pointer[NumPorts];
  bit divide_issued[NumThreads];
  int divider_busy_from[NumThreads];
  int divider_busy_until[NumThreads];
  int div_bus_taken[int];
  int wait_cycles[NumPorts][NumThreads];
  int flush_age[NumThreads];
  load_rec_t load_recs[$];
  int reset_cycle;
  bit throttle[NumThreads];
  int throttle_until[NumThreads];

  // Per-cycle decisions
  int winner[NumPorts];
  bit winner_live[NumPorts];
  op_t new_ops[$];
  pend_t ext_ops[$];
  bit bus_used[NumWakeupBuses];
  load_rec_t apply_rec;

  // Statistics and cover counts
  int stat_issued;
  int stat_freed;
  int stat_replayed;
  int stat_applied;
  int covers[string];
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

  // Stop at the first mismatch, because the model is out of step with the queue after it
  function automatic void report(string what);
    errors++;
    if (errors > 1) return;
    $display("  MISMATCH queue %0d seed %0d, cycle %0d: %s", Queue, seed, cycle, what);
    $display("  queue %0d: %0d passed, 1 failed", Queue, passed);
    $display("%0d passed, 1 failed", passed);
    $finish;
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

  function automatic void count_cover(string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
  endfunction

  // Poison bit of a load woken in this cycle: cycles since reset modulo 3
  function automatic poison_t bit_of(int at);
    return poison_t'(1 << ((at - reset_cycle) % PoisonW));
  endfunction

  function automatic poison_t hit_bit();
    return (apply.valid && apply.status == LoadHit) ? apply.poison : '0;
  endfunction

  function automatic poison_t cancel_bit();
    return (apply.valid && apply.status != LoadHit) ? apply.poison : '0;
  endfunction

  // Apply this cycle's status to a source after any bus capture
  function automatic void apply_status(inout bit ready, inout poison_t poison, input bit count);
    if ((poison & hit_bit()) != '0) begin
      poison &= ~hit_bit();
      if (count) count_cover("clear on hit");
    end
    if ((poison & cancel_bit()) != '0) begin
      ready  = 1'b0;
      poison = '0;
      if (count) count_cover(apply.status == LoadMiss ? "cancel on miss" : "cancel on conflict");
    end
  endfunction

  function automatic bit bus_hit(reg_class_e rclass, preg_t tag);
    for (int b = 0; b < NumWakeupBuses; b++) begin
      if (wakeup[b].valid && wakeup[b].rclass == rclass && wakeup[b].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic poison_t bus_poison(reg_class_e rclass, preg_t tag);
    for (int b = 0; b < NumWakeupBuses; b++) begin
      if (wakeup[b].valid && wakeup[b].rclass == rclass && wakeup[b].tag == tag) begin
        return wakeup[b].poison;
      end
    end
    return '0;
  endfunction

  // Wake a waiting source from the buses, then apply the status of the cycle
  function automatic bit settle_source(reg_class_e rclass, preg_t tag, inout bit ready,
                                       inout poison_t poison, input bit count);
    bit woken = 1'b0;
    if (!ready && bus_hit(rclass, tag)) begin
      ready  = 1'b1;
      poison = bus_poison(rclass, tag);
      woken  = 1'b1;
      if (count && poison != '0) count_cover("poisoned bus kept");
    end
    apply_status(ready, poison, count);
    return woken && ready;
  endfunction

  // Eligibility from the rules before the poison mask
  function automatic bit requesting(op_t op, int p);
    port_e port = port_e'(int'(queue_first_port(Queue)) + p);
    if (op.issued || !op.ready1 || !op.ready2 || op.port != port) return 1'b0;
    if (op.uop_class == UopDiv && (!div_idle[op.thread] || divide_issued[op.thread])) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit masked(op_t op);
    return ((op.poison1 | op.poison2) & poison_mask[op.thread]) != '0;
  endfunction

  function automatic bit eligible(op_t op, int p);
    return requesting(op, p) && !masked(op);
  endfunction

  // Oldest ready per thread, then the first thread from the port pointer
  function automatic void predict_select();
    for (int p = 0; p < NumPorts; p++) begin
      int oldest[NumThreads];
      bit throttled_waiting[NumThreads];
      foreach (oldest[t]) oldest[t] = -1;
      foreach (throttled_waiting[t]) throttled_waiting[t] = 1'b0;
      foreach (ents[i]) begin
        if (requesting(ents[i], p) && masked(ents[i])) begin
          if (((ents[i].poison1 | ents[i].poison2) & cancel_bit()) != '0)
            count_cover("masked by cancel");
          else throttled_waiting[ents[i].thread] = 1'b1;
        end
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
      for (int t = 0; t < Threads; t++) begin
        if (throttled_waiting[t]) begin
          count_cover("masked by throttle");
          if (winner_live[p] && ents[winner[p]].thread != t)
            count_cover("other thread beside throttle");
        end
      end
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

  // Throttle a thread for a while now and then, as the replay unit would
  function automatic void choose_throttle(bit allow);
    for (int t = 0; t < Threads; t++) begin
      if (!allow) begin
        throttle[t] = 1'b0;
      end else if (cycle >= throttle_until[t]) begin
        throttle[t] = !throttle[t];
        throttle_until[t] = cycle + (throttle[t] ? 40 + pick(160) : 100 + pick(300));
      end
    end
  endfunction

  // Apply the status of the load whose S+5 this is, unless this cycle's flush kills it
  function automatic void choose_apply();
    int k;
    apply = '0;
    foreach (load_recs[i]) begin
      if (load_recs[i].apply_cycle == cycle && !killed(load_recs[i].thread, load_recs[i].age)) begin
        if (apply.valid) report("two load statuses due in one cycle");
        k = pick(4);
        apply.valid = 1'b1;
        apply.thread = thread_t'(load_recs[i].thread);
        apply.seq = seq_t'(load_recs[i].age);
        apply.rob_idx = rob_idx_t'(load_recs[i].age * 5 + load_recs[i].thread);
        apply.status = (k < 2) ? LoadHit : (k == 2) ? LoadMiss : LoadConflict;
        apply.poison = load_recs[i].load_bit;
        apply_rec = load_recs[i];
        stat_applied++;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      poison_mask[t] = (throttle[t] ? '1 : '0) | cancel_bit();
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
        tag_poison[cls(rclass)][candidate] = '0;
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
    op.select_cycle = -1;
    op.returned = 1'b0;
    op.conflicted = 1'b0;
    op.poison1 = '0;
    op.poison2 = '0;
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
        ext.bus = (!bus_owned(BusLoad) && pick(3) == 0) ? int'(BusLoad) : -1;
        ext.rclass = RegNone;
        ext.tag = '0;
        ext.fixed = 1'b0;
        ext.poison = '0;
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
          wakeup[b].poison = op.poison1 | op.poison2;
          if (wakeup[b].poison != '0) count_cover("poisoned ALU bus");
          bus_used[b] = 1'b1;
        end
      end
    end
    foreach (pend[i]) begin
      if (pend[i].due >= 0 && pend[i].due <= cycle && !killed(pend[i].thread, pend[i].age)) begin
        int b = pend[i].bus;

        // A micro-op dropped on its port in this cycle drives no bus
        if ((pend[i].poison & cancel_bit()) != '0) continue;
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

          // The load bus carries the bit of its cycle, the FP bus what its issue register holds
          if (b == BusLoad) begin
            wakeup[b].poison = bit_of(cycle);
            if (!pend[i].fixed) begin
              load_recs.push_back('{thread: pend[i].thread, age: pend[i].age,
                                  apply_cycle: cycle + 2, load_bit: bit_of(cycle), poison: '0,
                                  own: 1'b0, rclass: pend[i].rclass, tag: pend[i].tag});
            end
          end else if (b == BusFp && pend[i].fixed) begin
            wakeup[b].poison = pend[i].poison;
          end
        end else if (pend[i].fixed) begin
          report($sformatf("own delayed wakeup lost its bus %0d", pend[i].bus));
        end
      end
    end
  endfunction

  // Read a source as rename does, with the buses and the status of the same cycle
  function automatic void read_source(reg_class_e rclass, preg_t tag, output bit ready,
                                      output poison_t poison);
    ready  = 1'b1;
    poison = '0;
    if (rclass == RegNone) return;
    ready  = tag_ready[cls(rclass)][tag];
    poison = tag_poison[cls(rclass)][tag];
    void'(settle_source(rclass, tag, ready, poison, 1'b0));
    if (ready && poison != '0) begin
      count_cover(bus_hit(rclass, tag) ? "dispatch poison from bus" : "dispatch poison from table");
    end
  endfunction

  // Fill in source ready and poison bits as rename would, with the same-cycle bypass
  function automatic void drive_dispatch_ready();
    int k = 0;
    for (int slot = 0; slot < Width; slot++) begin
      if (dispatch.slot[slot].valid && port_queue(
              dispatch.slot[slot].port
          ) == Queue && dispatch.slot[slot].port != PortNone) begin
        read_source(new_ops[k].src1_class, new_ops[k].src1, new_ops[k].ready1, new_ops[k].poison1);
        read_source(new_ops[k].src2_class, new_ops[k].src2, new_ops[k].ready2, new_ops[k].poison2);
        dispatch.slot[slot].src1_ready  = new_ops[k].ready1;
        dispatch.slot[slot].src1_poison = new_ops[k].poison1;
        dispatch.slot[slot].src2_ready  = new_ops[k].ready2;
        dispatch.slot[slot].src2_poison = new_ops[k].poison2;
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
        op_t     op = ents[winner[p]];
        bit      fixed = op.dst_class != RegNone && op.uop_class != UopDiv;
        // A zero-latency bus carries the poison of its micro-op, less the bit of a hit of the cycle
        bit      zero_latency = latency_of_port(op.port) == 0;
        poison_t carried = (op.poison1 | op.poison2) & ~hit_bit();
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
                                                  || (zero_latency
                                                      && (wake[p].poison & ~hit_bit())
                                                      != carried)))) begin
          report($sformatf(
                 "port %0d wake expected %0b tag %0d poison %03b seen %0b tag %0d poison %03b",
                 p,
                 fixed,
                 op.dst,
                 carried,
                 wake[p].valid,
                 wake[p].tag,
                 wake[p].poison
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
        tag_alloc[cls(done_tags[i].rclass)][done_tags[i].tag]  = 1'b0;
        tag_ready[cls(done_tags[i].rclass)][done_tags[i].tag]  = 1'b1;
        tag_poison[cls(done_tags[i].rclass)][done_tags[i].tag] = '0;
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

  // A producer is done once its register is ready without poison
  function automatic void retire_final();
    tag_ref_t keep_list[$];
    foreach (live_tags[i]) begin
      int c = cls(live_tags[i].rclass);
      if (tag_ready[c][live_tags[i].tag] && tag_poison[c][live_tags[i].tag] == '0) begin
        done_tags.push_back(live_tags[i]);
      end else begin
        keep_list.push_back(live_tags[i]);
      end
    end
    live_tags = keep_list;
  endfunction

  function automatic pend_t make_pend(int thread, int age, int due, int bus, reg_class_e rclass,
                                      preg_t tag, bit fixed, poison_t poison);
    pend_t entry;
    entry.thread = thread;
    entry.age = age;
    entry.due = due;
    entry.bus = bus;
    entry.rclass = rclass;
    entry.tag = tag;
    entry.fixed = fixed;
    entry.poison = poison;
    return entry;
  endfunction

  // Advance the model past the clock edge
  function automatic void update_model();
    op_t kept[$];
    pend_t pend_kept[$];
    load_rec_t recs_kept[$];
    poison_t hit = hit_bit();
    poison_t cancel = cancel_bit();

    // Grants: mark issued, move pointers, schedule delayed wakeups and load statuses
    for (int p = 0; p < NumPorts; p++) begin
      if (winner[p] >= 0) begin
        op_t op = ents[winner[p]];
        pointer[p] = (op.thread + 1) % Threads;
        if (winner_live[p]) begin
          poison_t carried = op.poison1 | op.poison2;
          stat_issued++;
          if (op.ready_cycle == cycle - 1) stat_back_to_back++;
          if (op.returned) count_cover("returned entry reselected");
          if (op.conflicted) count_cover("load reselected after conflict");
          if (op.uop_class == UopLoad) begin
            load_recs.push_back('{thread: op.thread, age: op.age,
                                apply_cycle: cycle + ApplyDelay,
                                load_bit: bit_of(cycle + WakeDelayLoad), poison: carried,
                                own: 1'b1, rclass: op.dst_class, tag: op.dst});
          end
          if (op.dst_class != RegNone) begin
            int lat = latency_of_port(op.port);
            if (op.uop_class == UopDiv) begin
              int done = cycle + 3 + pick(10);
              while (div_bus_taken.exists(done + 1)) done++;
              div_bus_taken[done+1] = 1;
              divider_busy_from[op.thread] = cycle + 2;
              divider_busy_until[op.thread] = done;
              stat_divides++;
              pend.push_back(
                  make_pend(op.thread, op.age, done + 1, BusDiv, op.dst_class, op.dst, 1'b1, carried
                  ));
            end else if (lat > 0) begin
              pend.push_back(make_pend(
                             op.thread,
                             op.age,
                             cycle + lat,
                             bus_of_port(
                                 op.port, op.uop_class
                             ),
                             op.dst_class,
                             op.dst,
                             1'b1,
                             carried
                             ));
            end
          end else if (op.uop_class == UopDiv) begin
            divider_busy_from[op.thread]  = cycle + 2;
            divider_busy_until[op.thread] = cycle + 3;
          end
        end
        ents[winner[p]].issued = 1'b1;
        ents[winner[p]].select_cycle = cycle;
        ents[winner[p]].returned = 1'b0;
        ents[winner[p]].conflicted = 1'b0;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      divide_issued[t] = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (winner_live[p] && ents[winner[p]].uop_class == UopDiv && ents[winner[p]].thread == t)
          divide_issued[t] = 1'b1;
      end
    end

    // Entries: drop the killed, free or return the issued, wake the rest
    foreach (ents[i]) begin
      op_t op = ents[i];
      bit  was_issued = 1'b0;
      for (int p = 0; p < NumPorts; p++) if (winner[p] == i) was_issued = 1'b1;
      if (killed(op.thread, op.age)) begin
        stat_killed++;
        if (op.issued && !was_issued) begin
          count_cover("flush of held entry");
          if (op.uop_class == UopLoad && cycle > op.select_cycle + 1)
            count_cover("held load flushed");
        end
        if (op.returned) count_cover("flush of returned entry");
        continue;
      end
      if (op.issued && !was_issued) begin
        if (cycle == op.select_cycle + 1 && ((op.poison1 | op.poison2) & cancel) != '0) begin
          // Dropped on its port: back to waiting, the divider never saw it
          op.issued   = 1'b0;
          op.returned = 1'b1;
          stat_replayed++;
          count_cover("held entry returned");
          if (op.uop_class == UopDiv) begin
            divider_busy_from[op.thread]  = -1;
            divider_busy_until[op.thread] = -1;
          end
        end else if (op.uop_class != UopLoad) begin
          stat_freed++;
          continue;
        end else if (apply.valid && apply_rec.own && apply_rec.thread == op.thread
                     && apply_rec.age == op.age) begin
          if (apply.status == LoadConflict) begin
            op.issued = 1'b0;
            op.conflicted = 1'b1;
            stat_replayed++;
          end else begin
            if (apply.status == LoadMiss) count_cover("missed load left MQ");
            stat_freed++;
            continue;
          end
        end
      end
      if (settle_source(op.src1_class, op.src1, op.ready1, op.poison1, 1'b1)) begin
        op.ready_cycle = cycle;
      end
      if (settle_source(op.src2_class, op.src2, op.ready2, op.poison2, 1'b1)) begin
        op.ready_cycle = cycle;
      end
      kept.push_back(op);
    end
    ents = kept;

    // Load records: drop the killed, the dropped in S+1 and the applied
    foreach (load_recs[i]) begin
      load_rec_t rec = load_recs[i];
      if (killed(rec.thread, rec.age)) continue;
      if (rec.own && cycle == rec.apply_cycle - ApplyDelay + 1 && (rec.poison & cancel) != '0) begin
        continue;
      end
      if (apply.valid && rec.apply_cycle == cycle) begin
        if (rec.rclass != RegNone && apply.status == LoadMiss) begin
          pend.push_back(
              make_pend(
              rec.thread, rec.age, cycle + 1 + pick(16), BusRefill, rec.rclass, rec.tag, 1'b0, '0));
        end else if (rec.rclass != RegNone && apply.status == LoadConflict && !rec.own) begin
          pend.push_back(
              make_pend(
              rec.thread, rec.age, cycle + 4 + pick(12), BusLoad, rec.rclass, rec.tag, 1'b0, '0));
        end
        continue;
      end
      rec.poison &= ~hit;
      recs_kept.push_back(rec);
    end
    load_recs = recs_kept;

    // Pending wakeups: drop the delivered, the killed and those dropped on their port
    foreach (pend[i]) begin
      if (pend[i].due < 0) continue;
      if (killed(pend[i].thread, pend[i].age)) begin
        if (pend[i].rclass != RegNone) retire_tag(pend[i].rclass, pend[i].tag);
        continue;
      end
      if ((pend[i].poison & cancel) != '0) begin
        count_cover("delayed wakeup dropped");
        continue;
      end
      pend[i].poison &= ~hit;
      pend_kept.push_back(pend[i]);
    end
    pend = pend_kept;

    // Busy model: buses mark tags ready, then the status of the cycle applies
    for (int b = 0; b < NumWakeupBuses; b++) begin
      if (wakeup[b].valid) begin
        tag_ready[cls(wakeup[b].rclass)][wakeup[b].tag]  = 1'b1;
        tag_poison[cls(wakeup[b].rclass)][wakeup[b].tag] = wakeup[b].poison;
      end
    end
    if (apply.valid) begin
      for (int c = 0; c < 2; c++) begin
        for (int tag = 0; tag < 256; tag++) begin
          apply_status(tag_ready[c][tag], tag_poison[c][tag], 1'b0);
        end
      end
    end
    retire_final();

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

  // Print the cover counts and fail a seed that misses one that applies to this queue
  function automatic void check_covers();
    string names[$];
    string line;
    names = '{
        "poisoned bus kept",
        "dispatch poison from bus",
        "dispatch poison from table",
        "clear on hit",
        "cancel on miss",
        "cancel on conflict",
        "held entry returned",
        "returned entry reselected",
        "masked by cancel",
        "masked by throttle",
        "other thread beside throttle",
        "flush of held entry",
        "flush of returned entry"
    };
    if (Queue == QueueIq0 || Queue == QueueIq1) names.push_back("poisoned ALU bus");
    if (Queue != QueueIq0) names.push_back("delayed wakeup dropped");
    if (Queue == QueueMq) begin
      names.push_back("load reselected after conflict");
      names.push_back("missed load left MQ");
      names.push_back("held load flushed");
    end
    line = "  covers:";
    foreach (names[i]) begin
      int count = covers.exists(names[i]) ? covers[names[i]] : 0;
      line = {line, $sformatf(" %s %0d,", names[i], count)};
      if (count == 0) report($sformatf("cover %s never reached", names[i]));
    end
    $display("%s", line.substr(0, line.len() - 2));
  endfunction

  // Clear the model as a reset does
  function automatic void reset_model();
    ents.delete();
    pend.delete();
    live_tags.delete();
    done_tags.delete();
    div_bus_taken.delete();
    load_recs.delete();
    for (int c = 0; c < 2; c++) begin
      for (int tag = 0; tag < 256; tag++) begin
        tag_ready[c][tag]  = 1'b1;
        tag_poison[c][tag] = '0;
        tag_alloc[c][tag]  = 1'b0;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      throttle[t] = 1'b0;
      throttle_until[t] = cycle + 50 + pick(300);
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
    choose_throttle(traffic);
    choose_apply();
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
    apply = '0;
    poison_mask = '0;
    stat_reset_dropped += ents.size();
    reset_model();
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    reset_cycle = cycle;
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
    apply = '0;
    poison_mask = '0;
    cycle = 0;
    reset_cycle = 0;
    wait (start);
    $display("issue queue %0d: %0d entries, %0d ports, %0d threads", Queue, Entries, NumPorts,
             Threads);
    @(negedge clk);
    foreach (seeds[s]) begin
      int drained;
      int reset_at;
      rng = seeds[s];
      seed = seeds[s];
      errors = 0;
      stat_issued = 0;
      stat_freed = 0;
      stat_replayed = 0;
      stat_applied = 0;
      covers.delete();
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
      // Run the traffic and then the drain from one call site, because the model holds a copy
      // of run_cycle for every call site
      drained = 0;
      for (int c = 0; c < RandomCycles || (drained < DrainLimit &&
           (ents.size() > 0 || pend.size() > 0 || load_recs.size() > 0)); c++) begin
        if (c == reset_at) apply_reset();
        run_cycle(c < RandomCycles);
        if (c >= RandomCycles) drained++;
        if (c < RandomCycles && c % 1000 == 999) begin
          $display("  seed %0d: %0d cycles, %0d issued, %0d replayed", seeds[s], c + 1,
                   stat_issued, stat_replayed);
        end
      end
      if (ents.size() > 0) begin
        report($sformatf("%0d entries never issued", ents.size()));
        foreach (ents[i]) begin
          $display(
              "    stuck: thread %0d age %0d port %0d s1 %0d/%0d r%0b p%03b (ready %0b alloc %0b) s2 %0d/%0d r%0b p%03b (ready %0b alloc %0b) iss %0b",
              ents[i].thread, ents[i].age, ents[i].port, ents[i].src1_class, ents[i].src1,
              ents[i].ready1, ents[i].poison1, tag_ready[cls(ents[i].src1_class)][ents[i].src1],
              tag_alloc[cls(ents[i].src1_class)][ents[i].src1], ents[i].src2_class, ents[i].src2,
              ents[i].ready2, ents[i].poison2, tag_ready[cls(ents[i].src2_class)][ents[i].src2],
              tag_alloc[cls(ents[i].src2_class)][ents[i].src2], ents[i].issued);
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
      if (stat_dispatched != stat_freed + stat_killed + stat_reset_dropped) begin
        report($sformatf(
               "dispatched %0d but freed %0d, killed %0d, dropped by reset %0d",
               stat_dispatched,
               stat_freed,
               stat_killed,
               stat_reset_dropped
               ));
      end
      check_covers();
      if (stat_back_to_back == 0) report("no back-to-back issue seen");
      if (stat_flushes == 0 || stat_killed == 0) report("no flush traffic seen");
      if (stat_full == 0) report("queue never filled");
      if (Queue == QueueIq1 && stat_divides == 0) report("no divide issued");
      $display(
          "  seed %0d: dispatched %0d issued %0d replayed %0d statuses %0d killed %0d flushes %0d back-to-back %0d full %0d max wait %0d: %s",
          seeds[s], stat_dispatched, stat_issued, stat_replayed, stat_applied, stat_killed,
          stat_flushes, stat_back_to_back, stat_full, stat_max_wait, errors == 0 ? "PASS" : "FAIL");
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
