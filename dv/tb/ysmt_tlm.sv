// Engine reference model

module ysmt_tlm
  import ysmt_pkg::*;
#(
    parameter int unsigned ProgressBound = 32,
    parameter int unsigned QuietCycles = 8,
    parameter int unsigned WalkWindow = 400
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [NumThreads-1:0]            fe_valid_i,
    input count_t    [NumThreads-1:0]            fe_count_i,
    input fe_uop_t   [NumThreads-1:0][Width-1:0] fe_group_i,
    input count_t    [NumThreads-1:0]            fe_accept_i,
    input redirect_t [NumThreads-1:0]            redirect_i,

    input issue_t       [NumIssuePorts-1:0] issue_i,
    input cpl_t         [  NumCplPorts-1:0] cpl_i,
    input load_status_t                     load_status_i,
    input logic         [   NumThreads-1:0] div_idle_i,
    input logic         [   NumThreads-1:0] sq_release_i,

    input flush_t   [    NumThreads-1:0] flush_i,
    input retire_t  [NumRetireSlots-1:0] retire_i,
    input rf_read_t [NumRetireSlots-1:0] rf_read_i,
    input xlen_t    [NumRetireSlots-1:0] rf_read_data_i,

    input logic  [NumThreads-1:0] irq_i,
    input xlen_t [NumThreads-1:0] trap_vector_i,

    input thread_status_t [NumThreads-1:0] status_i,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic        apb_pready_i,
    input logic        apb_pslverr_i,

    output int unsigned                  error_count_o,
    output int unsigned                  status_error_count_o,
    output logic        [NumThreads-1:0] drained_o
);

  localparam int unsigned SeqSpace = 1 << SeqW;
  localparam int unsigned SeqHalf = SeqSpace / 2;
  localparam int unsigned NoProducer = 'hffff;

  // Register states seen at the ports
  typedef enum logic [1:0] {
    PregFree,
    PregCommitted,
    PregInFlight
  } preg_state_e;

  typedef struct {
    preg_state_e state;
    int unsigned thread;
    int unsigned tag;
  } preg_info_t;

  // One micro-op taken from the front end
  typedef struct {
    bit           live;
    bit           killed;
    fe_uop_t      uop;
    longint       accept_cycle;
    longint       kill_cycle;
    sq_idx_t      sq_idx;
    reg_class_e   dst_class;
    reg_class_e   src_class[2];
    areg_t        src_arch[2];
    int unsigned  src_producer[2];
    int unsigned  issues;
    int unsigned  completions;
    longint       first_issue;
    longint       last_issue;
    int unsigned  last_port;
    rob_idx_t     rob_idx;
    bit           dst_known;
    preg_t        dst;
    bit           completed;
    longint       cpl_cycle;
    int unsigned  cpl_port;
    bit           exception;
    cause_t       cause;
    bit           refetch;
    bit           mispredict;
    xlen_t        target;
    longint       data_ready;
    bit           status_seen;
    load_status_e last_status;
  } entry_t;

  typedef struct {
    bit     valid;
    seq_t   seq;
    xlen_t  target;
    longint cycle;
  } mispredict_t;

  typedef struct {
    bit     valid;
    seq_t   seq;
    xlen_t  pc;
    insn_t  insn;
    longint cycle;
  } head_record_t;

  entry_t       entries               [NumThreads] [SeqSpace];
  preg_info_t   pregs                 [         2] [     256];
  preg_t        committed_map         [NumThreads] [       2] [NumArchRegs];
  int unsigned  producer_map          [NumThreads] [       2] [NumArchRegs];

  seq_t         head_seq              [NumThreads];
  seq_t         next_seq              [NumThreads];
  int unsigned  live_count            [NumThreads];
  sq_idx_t      next_sq_idx           [NumThreads];
  int           sq_held               [NumThreads];
  mispredict_t  mispredict_now        [NumThreads];
  mispredict_t  mispredict_due        [NumThreads];
  mispredict_t  mispredict_wait       [NumThreads];
  longint       mispredict_wait_until [NumThreads];
  head_record_t last_flush_head       [NumThreads];
  head_record_t last_trap             [NumThreads];
  longint       last_event            [NumThreads];
  longint       last_flush            [NumThreads];
  bit           walk_possible         [NumThreads];
  longint       last_div_busy         [NumThreads];
  seq_t         unissued_seq          [NumThreads];
  longint       unissued_since        [NumThreads];
  bit           irq_seen              [NumThreads];
  bit           serial_wait           [NumThreads];
  seq_t         serial_seq            [NumThreads];
  longint       serial_accept         [NumThreads];

  // Counters of the whole run
  longint       accepted              [NumThreads];
  longint       retired               [NumThreads];
  longint       retired_insns         [NumThreads];

  // Load dependence of the retired stream, from the architectural registers
  longint       dep_position          [NumThreads];
  longint       dep_load_writer       [NumThreads] [       2] [NumArchRegs];
  bit           dep_load_near         [NumThreads] [       2] [NumArchRegs];
  longint       dep_uops;

  // Full flushes close behind a committed store of their thread
  longint       last_store_retire     [NumThreads];
  longint       store_flush_gap_min;
  longint       cover_store_flush_next;
  longint       cover_store_flush_before_retire;
  longint       dep_load_fed;
  longint       dep_loads;
  longint       dep_loads_near;
  longint       killed                [NumThreads];
  longint       issued                [NumThreads];
  longint       replayed              [NumThreads];
  longint       flushes               [NumThreads];
  longint       mispredict_flushes    [NumThreads];
  longint       full_flushes          [NumThreads];
  longint       trap_slots            [NumThreads];
  longint       cycle;
  int unsigned  cycles_since_reset;
  int unsigned  errors;
  int unsigned  max_printed;
  bit           trace;
  bit           walk_log;
  int unsigned  max_wait;
  int unsigned  thread_max_wait       [NumThreads];
  int unsigned  flush_ready_kills     [NumThreads];
  int unsigned  flush_reuses;
  int unsigned  double_flush_accepts;
  int unsigned  double_flushes;
  longint       preg_flush_cycle      [         2] [     256];
  int unsigned  preg_flush_thread     [         2] [     256];
  int unsigned  progress_samples;
  int unsigned  max_int_inflight;
  int unsigned  max_fp_inflight;
  int unsigned  max_rob_total;
  int unsigned  drain_checks;
  int unsigned  stable_checks;
  int unsigned  boundary_head_flushes;
  int unsigned  boundary_next_flushes;
  int unsigned  resets_seen;
  int unsigned  first_cycle_offers;

  // Load status expected this cycle from loads presented three cycles earlier
  typedef struct {
    bit      valid;
    thread_t thread;
    seq_t    seq;
  } load_expect_t;
  load_expect_t load_expect[LoadStatusDelay+1];

  rf_read_t [NumRetireSlots-1:0] rf_read_prev;
  xlen_t    [NumRetireSlots-1:0] rf_data_prev;

  assign error_count_o = errors;
  assign status_error_count_o = int'(status_count_differences);

  // Report one mismatch
  function automatic void fail(string message);
    errors++;
    if (errors <= max_printed) $display("[%0d] TLM ERROR: %s", cycle, message);
    if (errors == max_printed + 1) $display("[%0d] TLM: further errors not printed", cycle);
  endfunction

  function automatic int unsigned class_index(reg_class_e rclass);
    return (rclass == RegFp) ? 1 : 0;
  endfunction

  function automatic int unsigned pool_size(reg_class_e rclass);
    return (rclass == RegFp) ? NumFpPregs : NumIntPregs;
  endfunction

  function automatic int unsigned seq_distance(seq_t a, seq_t base);
    seq_t distance;
    distance = a - base;
    return int'(distance);
  endfunction

  function automatic string uop_name(int unsigned thread, seq_t seq);
    return $sformatf("t%0d seq %0d pc %h", thread, seq, entries[thread][seq].uop.pc);
  endfunction

  function automatic bit class_on_port(uop_class_e uop_class, int unsigned port);
    case (port)
      PortAlu0, PortAlu1: return uop_class == UopAlu;
      PortAluBr:          return uop_class == UopAlu || uop_class == UopBranch;
      PortMdu:            return uop_class == UopMul || uop_class == UopDiv;
      PortLoad:           return uop_class == UopLoad;
      PortStore:          return uop_class == UopStore;
      PortFp:             return uop_class == UopFp;
      default:            return 0;
    endcase
  endfunction

  // A serializing micro-op runs on ALU/BR whatever its class
  function automatic bit has_port(int unsigned thread, seq_t seq);
    if (entries[thread][seq].uop.exception) return 0;
    return entries[thread][seq].uop.uop_class != UopNone;
  endfunction

  // Destination class after rename: none for x0 and for front-end exceptions
  function automatic reg_class_e renamed_dst(fe_uop_t uop);
    if (uop.exception) return RegNone;
    if (uop.dst_class == RegInt && uop.dst == 0) return RegNone;
    return uop.dst_class;
  endfunction

  // Cycle from which a consumer may read the result
  function automatic longint result_ready(int unsigned thread, seq_t seq);
    entry_t producer;
    producer = entries[thread][seq];
    if (!has_port(thread, seq)) return producer.accept_cycle + 3;
    if (producer.issues == 0) return -1;
    case (producer.uop.uop_class)
      UopAlu, UopBranch: return producer.last_issue + 1;
      UopFp:             return producer.last_issue + 2;
      UopMul:            return producer.last_issue + 3;
      UopDiv:            return producer.completed ? producer.cpl_cycle + 1 : -1;
      UopLoad: begin
        if (producer.completed && producer.cpl_port == CplRefill) return producer.cpl_cycle + 1;
        return producer.last_issue + 4;
      end
      default:           return producer.last_issue + 1;
    endcase
  endfunction

  // Clear every piece of state, as a reset of the engine does
  function automatic void reset_model();
    for (int t = 0; t < NumThreads; t++) begin
      for (int s = 0; s < SeqSpace; s++) begin
        entries[t][s].live   = 0;
        entries[t][s].killed = 0;
      end
      for (int c = 0; c < 2; c++) begin
        for (int a = 0; a < NumArchRegs; a++) producer_map[t][c][a] = NoProducer;
      end
      head_seq[t] = '0;
      next_seq[t] = '0;
      live_count[t] = 0;
      next_sq_idx[t] = '0;
      sq_held[t] = 0;
      mispredict_now[t].valid = 0;
      mispredict_due[t].valid = 0;
      mispredict_wait[t].valid = 0;
      last_flush_head[t].valid = 0;
      last_trap[t].valid = 0;
      last_event[t] = cycle;
      last_flush[t] = cycle;
      walk_possible[t] = 0;
      last_div_busy[t] = cycle;
      unissued_seq[t] = '0;
      unissued_since[t] = cycle;
      irq_seen[t] = 0;
      serial_wait[t] = 0;
      accepted[t] = 0;
      retired[t] = 0;
      retired_insns[t] = 0;
      issued[t] = 0;
      replayed[t] = 0;
    end

    // Map x1..x31 of T to 31T+1 on, f0..f31 to 32T on
    for (int p = 0; p < 256; p++) begin
      pregs[0][p].state = PregFree;
      pregs[1][p].state = PregFree;
    end
    pregs[0][0].state = PregCommitted;
    pregs[0][0].thread = 0;
    pregs[0][0].tag = 0;
    for (int t = 0; t < NumThreads; t++) begin
      committed_map[t][0][0] = '0;
      for (int a = 1; a < NumArchRegs; a++) begin
        committed_map[t][0][a] = preg_t'(31 * t + a);
        pregs[0][31*t+a].state = PregCommitted;
        pregs[0][31*t+a].thread = t;
        pregs[0][31*t+a].tag = a;
      end
      for (int a = 0; a < NumArchRegs; a++) begin
        committed_map[t][1][a] = preg_t'(32 * t + a);
        pregs[1][32*t+a].state = PregCommitted;
        pregs[1][32*t+a].thread = t;
        pregs[1][32*t+a].tag = a;
      end
    end
    for (int d = 0; d <= LoadStatusDelay; d++) load_expect[d].valid = 0;
    replay_reset();
    rf_read_prev = '0;
    rf_data_prev = '0;
  endfunction

  // Rebuild the newest writer of each register after a flush
  function automatic void rebuild_producers(int unsigned thread);
    seq_t seq;
    for (int c = 0; c < 2; c++) begin
      for (int a = 0; a < NumArchRegs; a++) producer_map[thread][c][a] = NoProducer;
    end
    seq = head_seq[thread];
    for (int n = 0; n < live_count[thread]; n++) begin
      if (entries[thread][seq].dst_class != RegNone) begin
        producer_map[thread][class_index(entries[thread][seq].dst_class)][
            entries[thread][seq].uop.dst] = seq;
      end
      seq++;
    end
  endfunction

  // Find a live entry by thread and sequence number
  function automatic bit lookup(int unsigned thread, seq_t seq, string what);
    if (thread >= NumThreads) begin
      fail($sformatf("%s: thread %0d out of range", what, thread));
      return 0;
    end
    if (entries[thread][seq].live) return 1;
    if (entries[thread][seq].killed) begin
      fail($sformatf(
           "%s of killed micro-op t%0d seq %0d (killed in cycle %0d)",
           what,
           thread,
           seq,
           entries[thread][seq].kill_cycle
           ));
    end else begin
      fail($sformatf("%s of unknown micro-op t%0d seq %0d", what, thread, seq));
    end
    return 0;
  endfunction

  // Take completions before the flushes of the same cycle
  function automatic void take_completions();
    for (int p = 0; p < NumCplPorts; p++) begin
      cpl_t cpl;
      int unsigned t;
      cpl = cpl_i[p];
      if (!cpl.valid) continue;
      t = cpl.thread;
      if (!lookup(t, cpl.seq, $sformatf("completion on port %0d", p))) continue;
      last_event[t] = cycle;
      if (entries[t][cpl.seq].issues == 0) begin
        fail($sformatf("completion on port %0d of %s that was never issued", p, uop_name(t, cpl.seq)
             ));
        continue;
      end
      if (cpl.rob_idx != entries[t][cpl.seq].rob_idx) begin
        fail($sformatf(
             "completion of %s echoes rob_idx %0d, issued with %0d",
             uop_name(
                 t, cpl.seq
             ),
             cpl.rob_idx,
             entries[t][cpl.seq].rob_idx
             ));
      end

      // Check the port against the class
      if (entries[t][cpl.seq].uop.serialize) begin
        if (p != PortAluBr)
          fail($sformatf("serializing %s completes on port %0d", uop_name(t, cpl.seq), p));
      end else
        case (entries[t][cpl.seq].uop.uop_class)
          UopAlu, UopBranch: begin
            if (p != entries[t][cpl.seq].last_port) begin
              fail($sformatf(
                   "%s issued on port %0d completes on port %0d",
                   uop_name(
                       t, cpl.seq
                   ),
                   entries[t][cpl.seq].last_port,
                   p
                   ));
            end
          end
          UopMul:
          if (p != PortMdu)
            fail($sformatf("multiply %s completes on port %0d", uop_name(t, cpl.seq), p));
          UopDiv:
          if (p != CplDiv)
            fail($sformatf("divide %s completes on port %0d", uop_name(t, cpl.seq), p));
          UopLoad: begin
            if (p != PortLoad && p != CplRefill) begin
              fail($sformatf("load %s completes on port %0d", uop_name(t, cpl.seq), p));
            end
          end
          UopStore:
          if (p != PortStore)
            fail($sformatf("store %s completes on port %0d", uop_name(t, cpl.seq), p));
          UopFp:
          if (p != PortFp) fail($sformatf("FP %s completes on port %0d", uop_name(t, cpl.seq), p));
          default:
          fail($sformatf("%s without a port completes on port %0d", uop_name(t, cpl.seq), p));
        endcase
      if ((p == CplDiv || p == CplRefill) &&
          (cpl.dst_class != entries[t][cpl.seq].dst_class ||
           (cpl.dst_class != RegNone && cpl.dst != entries[t][cpl.seq].dst))) begin
        fail($sformatf(
             "late completion of %s names register %0d/%0d, issued with %0d/%0d",
             uop_name(
                 t, cpl.seq
             ),
             cpl.dst_class,
             cpl.dst,
             entries[t][cpl.seq].dst_class,
             entries[t][cpl.seq].dst
             ));
      end

      entries[t][cpl.seq].completions++;
      if (entries[t][cpl.seq].completions > entries[t][cpl.seq].issues) begin
        fail($sformatf(
             "%s completes %0d times after %0d issues",
             uop_name(
                 t, cpl.seq
             ),
             entries[t][cpl.seq].completions,
             entries[t][cpl.seq].issues
             ));
      end
      entries[t][cpl.seq].completed = 1;
      entries[t][cpl.seq].cpl_cycle = cycle;
      entries[t][cpl.seq].cpl_port = p;
      entries[t][cpl.seq].exception = cpl.exception;
      entries[t][cpl.seq].cause = cpl.cause;
      entries[t][cpl.seq].refetch = cpl.refetch;
      entries[t][cpl.seq].mispredict = (p == PortAluBr) && cpl.mispredict;
      entries[t][cpl.seq].target = cpl.target;
      if (cpl.refetch && p != PortLoad && p != PortStore && p != CplRefill) begin
        fail($sformatf("refetch reported on port %0d", p));
      end
      if (cpl.mispredict && p != PortAluBr) fail($sformatf("mispredict reported on port %0d", p));

      if (p == PortAluBr) cp_complete(t, cpl.seq, cpl.mispredict);

      // Remember a mispredict, taken in the next cycle
      if (p == PortAluBr && cpl.mispredict) begin
        mispredict_now[t].valid = 1;
        mispredict_now[t].seq = cpl.seq;
        mispredict_now[t].target = cpl.target;
        mispredict_now[t].cycle = cycle;
      end
    end
  endfunction

  // Load status, exactly three cycles after the load was presented
  function automatic void take_load_status();
    load_expect_t expected;
    for (int d = LoadStatusDelay; d > 0; d--) load_expect[d] = load_expect[d-1];
    load_expect[0].valid = 0;
    expected = load_expect[LoadStatusDelay];
    if (expected.valid && !load_status_i.valid) begin
      fail($sformatf(
           "no load status for t%0d seq %0d presented in cycle %0d",
           expected.thread,
           expected.seq,
           cycle - LoadStatusDelay
           ));
    end else if (!expected.valid && load_status_i.valid) begin
      fail($sformatf(
           "load status for t%0d seq %0d without a load three cycles earlier",
           load_status_i.thread,
           load_status_i.seq
           ));
    end else if (expected.valid &&
                 (expected.thread != load_status_i.thread || expected.seq != load_status_i.seq)) begin
      fail($sformatf(
           "load status for t%0d seq %0d, expected t%0d seq %0d",
           load_status_i.thread,
           load_status_i.seq,
           expected.thread,
           expected.seq
           ));
    end
    if (load_status_i.valid && load_status_i.thread < NumThreads &&
        entries[load_status_i.thread][load_status_i.seq].live) begin
      entries[load_status_i.thread][load_status_i.seq].status_seen = 1;
      entries[load_status_i.thread][load_status_i.seq].last_status = load_status_i.status;
    end
    replay_status_seen();
  endfunction

  // Check the retire slots against the oldest micro-ops and the reads of C+1
  function automatic void take_retire();
    bit gap;
    int unsigned thread;
    gap = 0;
    thread = retire_i[0].thread;
    for (int i = 0; i < NumRetireSlots; i++) begin
      retire_t slot;
      seq_t seq;
      entry_t entry;
      slot = retire_i[i];
      if (!slot.valid) begin
        gap = 1;
        if (rf_read_prev[i].valid) fail($sformatf("register read for empty retire slot %0d", i));
        continue;
      end
      if (gap) fail($sformatf("retire slot %0d valid after an empty slot", i));
      if (slot.thread != thread)
        fail($sformatf("retire slot %0d of thread %0d beside thread %0d", i, slot.thread, thread));
      if (slot.thread >= NumThreads) continue;
      thread = slot.thread;
      last_event[thread] = cycle;

      if (trace) begin
        $display("[%0d] TLM retire t%0d pc %h trap %0d cause %0d, head seq %0d pc %h", cycle,
                 thread, slot.pc, slot.trap, slot.cause, head_seq[thread],
                 entries[thread][head_seq[thread]].uop.pc);
      end

      // Trap slots name the head even when the flush has already killed it
      if (slot.trap) begin
        trap_slots[thread]++;
        retired[thread]++;
        if (slot.rd_class != RegNone) fail("trap slot with a destination");
        if (rf_read_prev[i].valid) fail("register read for a trap slot");
        if (slot.npc != trap_vector_i[thread]) begin
          fail($sformatf("trap slot npc %h, trap vector %h", slot.npc, trap_vector_i[thread]));
        end
        if (slot.intr && (slot.cause != 6'd11 || !irq_seen[thread])) begin
          fail($sformatf("interrupt slot with cause %0d, irq seen %0d", slot.cause, irq_seen[thread]
               ));
        end
        if (live_count[thread] != 0 && entries[thread][head_seq[thread]].uop.pc == slot.pc &&
            entries[thread][head_seq[thread]].uop.insn == slot.insn && !slot.intr) begin
          seq   = head_seq[thread];
          entry = entries[thread][seq];
          if (!entry.uop.exception && !(entry.completed && entry.exception)) begin
            fail($sformatf("trap slot for %s, which raised no exception", uop_name(thread, seq)));
          end else if ((entry.uop.exception ? entry.uop.cause : entry.cause) != slot.cause) begin
            fail($sformatf(
                 "trap slot cause %0d for %s, raised %0d",
                 slot.cause,
                 uop_name(
                     thread, seq
                 ),
                 entry.uop.exception ? entry.uop.cause : entry.cause
                 ));
          end
          last_trap[thread].valid = 1;
          last_trap[thread].seq   = seq;
          last_trap[thread].cycle = cycle;
          retire_entry(thread, seq, 0);
        end else if (live_count[thread] != 0 && entries[thread][head_seq[thread]].uop.pc == slot.pc &&
                     slot.intr) begin
          // The interrupted micro-op stays for the full flush to kill
        end else if (last_flush_head[thread].valid && cycle - last_flush_head[thread].cycle <= 4 &&
                     last_flush_head[thread].pc == slot.pc &&
                     (slot.intr || last_flush_head[thread].insn == slot.insn)) begin
          last_flush_head[thread].valid = 0;
        end else begin
          fail($sformatf(
               "trap slot pc %h insn %h does not name the head of thread %0d (head pc %h)",
               slot.pc,
               slot.insn,
               thread,
               (live_count[thread] != 0) ? entries[thread][head_seq[thread]].uop.pc : '0
               ));
        end
        continue;
      end

      // Match a normal slot with the oldest micro-op
      if (live_count[thread] == 0) begin
        fail($sformatf("retire of pc %h with nothing in flight on thread %0d", slot.pc, thread));
        continue;
      end
      seq   = head_seq[thread];
      entry = entries[thread][seq];
      if (slot.pc != entry.uop.pc || slot.insn != entry.uop.insn) begin
        fail($sformatf(
             "retire slot %0d pc %h insn %h, oldest is %s insn %h",
             i,
             slot.pc,
             slot.insn,
             uop_name(
                 thread, seq
             ),
             entry.uop.insn
             ));
      end
      if (slot.intr) fail("interrupt flag without trap");
      if (has_port(thread, seq) && !entry.completed) begin
        fail($sformatf("%s retires before it completed", uop_name(thread, seq)));
      end
      if (entry.uop.exception || (entry.completed && entry.exception)) begin
        fail($sformatf("%s retires normally after an exception", uop_name(thread, seq)));
      end
      if (entry.completed && entry.refetch)
        fail($sformatf("%s retires after a refetch", uop_name(thread, seq)));
      if (slot.store != (entry.uop.uop_class == UopStore)) begin
        fail($sformatf("%s store flag %0d", uop_name(thread, seq), slot.store));
      end
      if (entry.uop.serialize) begin
        // Returns and fences resolve their own next pc
      end else if (entry.uop.branch) begin
        if (entry.completed && slot.npc != entry.target) begin
          fail($sformatf(
               "%s npc %h, resolved target %h", uop_name(thread, seq), slot.npc, entry.target));
        end
      end else if (slot.npc != entry.uop.pc + 64'd4) begin
        fail($sformatf("%s npc %h, expected pc + 4", uop_name(thread, seq), slot.npc));
      end

      // Check the destination and its register read
      if (slot.rd_class != entry.dst_class ||
          (entry.dst_class != RegNone && slot.rd != entry.uop.dst)) begin
        fail($sformatf(
             "%s retires rd %0d/%0d, expected %0d/%0d",
             uop_name(
                 thread, seq
             ),
             slot.rd_class,
             slot.rd,
             entry.dst_class,
             entry.uop.dst
             ));
      end
      if (entry.dst_class == RegNone) begin
        if (rf_read_prev[i].valid)
          fail($sformatf("register read for %s without destination", uop_name(thread, seq)));
        if (slot.rd_wdata != 0)
          fail($sformatf(
               "%s without destination shows wdata %h", uop_name(thread, seq), slot.rd_wdata));
      end else begin
        if (!rf_read_prev[i].valid || rf_read_prev[i].rclass != entry.dst_class) begin
          fail($sformatf(
               "no register read in C+1 for retire slot %0d (%s)", i, uop_name(thread, seq)));
        end else begin
          if (entry.dst_known && rf_read_prev[i].preg != entry.dst) begin
            fail($sformatf(
                 "%s reads register %0d at retire, issued with %0d",
                 uop_name(
                     thread, seq
                 ),
                 rf_read_prev[i].preg,
                 entry.dst
                 ));
          end
          if (!entry.dst_known) claim_dst(thread, seq, rf_read_prev[i].preg);
          if (slot.rd_wdata != rf_data_prev[i]) begin
            fail($sformatf(
                 "%s wdata %h, register file returned %h",
                 uop_name(
                     thread, seq
                 ),
                 slot.rd_wdata,
                 rf_data_prev[i]
                 ));
          end
        end
      end
      retire_entry(thread, seq, 1);
    end
  endfunction

  // Count the retired micro-ops that read a load result, and the loads read within four
  function automatic void measure_load_dependence(int unsigned thread, entry_t entry);
    bit fed;
    fed = 0;
    dep_uops++;
    for (int k = 0; k < 2; k++) begin
      int c;
      longint writer;
      if (entry.src_class[k] == RegNone) continue;
      if (entry.src_class[k] == RegInt && entry.src_arch[k] == 0) continue;
      c = class_index(entry.src_class[k]);
      writer = dep_load_writer[thread][c][entry.src_arch[k]];
      if (writer < 0) continue;
      fed = 1;
      if (dep_position[thread] - writer <= 4 && !dep_load_near[thread][c][entry.src_arch[k]]) begin
        dep_load_near[thread][c][entry.src_arch[k]] = 1;
        dep_loads_near++;
      end
    end
    if (fed) dep_load_fed++;

    // Record the newest writer of the destination
    if (entry.dst_class != RegNone && !(entry.dst_class == RegInt && entry.uop.dst == 0)) begin
      int c;
      c = class_index(entry.dst_class);
      dep_load_writer[thread][c][entry.uop.dst] = entry.uop.uop_class == UopLoad ?
          dep_position[thread] : -1;
      dep_load_near[thread][c][entry.uop.dst] = 0;
    end
    if (entry.uop.uop_class == UopLoad) dep_loads++;
    dep_position[thread]++;
  endfunction

  // Remove the head entry and commit its mapping
  function automatic void retire_entry(int unsigned thread, seq_t seq, bit normal);
    entry_t entry;
    entry = entries[thread][seq];

    // Check the reads of each source against its producer's result
    if (normal) begin
      for (int k = 0; k < 2; k++) begin
        longint ready;
        if (entry.src_producer[k] == NoProducer || !has_port(thread, seq)) continue;
        ready = result_ready(thread, seq_t'(entry.src_producer[k]));
        if (ready < 0 || entry.last_issue < ready) begin
          fail($sformatf(
               "%s last presented in cycle %0d, source %0d of seq %0d readable from %0d",
               uop_name(
                   thread, seq
               ),
               entry.last_issue,
               k,
               entry.src_producer[k],
               ready
               ));
        end
      end
    end

    if (normal && entry.dst_class != RegNone && entry.dst_known) begin
      int unsigned c;
      preg_t old;
      c = class_index(entry.dst_class);
      old = committed_map[thread][c][entry.uop.dst];
      pregs[c][old].state = PregFree;
      pregs[c][entry.dst].state = PregCommitted;
      pregs[c][entry.dst].thread = thread;
      pregs[c][entry.dst].tag = entry.uop.dst;
      committed_map[thread][c][entry.uop.dst] = entry.dst;
    end
    // A trapped micro-op gives its register back, as the full flush that follows does
    if (!normal && entry.dst_known) begin
      int unsigned c;
      c = class_index(entry.dst_class);
      if (pregs[c][entry.dst].state == PregInFlight && pregs[c][entry.dst].tag == seq) begin
        pregs[c][entry.dst].state = PregFree;
      end
    end
    if (entry.dst_class != RegNone && producer_map[thread][class_index(
            entry.dst_class
        )][entry.uop.dst] == seq) begin
      producer_map[thread][class_index(entry.dst_class)][entry.uop.dst] = NoProducer;
    end
    // Nothing younger is taken before a serializing micro-op commits, two cycles before this
    if (serial_wait[thread] && serial_seq[thread] == seq) begin
      serial_wait[thread] = 0;
      if (serial_accept[thread] < cycle - 2) begin
        fail($sformatf(
             "pc %h taken in cycle %0d while serializing %s retires in %0d",
             entries[thread][seq+1'b1].uop.pc,
             serial_accept[thread],
             uop_name(
                 thread, seq
             ),
             cycle
             ));
      end
    end
    if (normal) retired_insns[thread]++;
    if (normal) measure_load_dependence(thread, entry);
    cp_leave(thread, seq, cycle);
    if (normal && entry.uop.uop_class == UopStore) last_store_retire[thread] = cycle;
    if (normal) retired[thread]++;
    // Retiring past the oldest unissued micro-op keeps its issue in the wait measurement
    if (has_port(thread, seq) && entries[thread][seq].first_issue + 1 > unissued_since[thread]) begin
      unissued_since[thread] = entries[thread][seq].first_issue + 1;
    end
    entries[thread][seq].live = 0;
    head_seq[thread] = seq + 1'b1;
    live_count[thread]--;
  endfunction

  // Take a register for an in-flight destination
  function automatic void claim_dst(int unsigned thread, seq_t seq, preg_t preg);
    int unsigned c;
    c = class_index(entries[thread][seq].dst_class);
    if (preg >= pool_size(entries[thread][seq].dst_class) || (c == 0 && preg == 0)) begin
      fail($sformatf("%s gets register %0d outside its pool", uop_name(thread, seq), preg));
      return;
    end
    if (pregs[c][preg].state == PregCommitted) begin
      fail($sformatf(
           "%s writes register %0d/%0d, mapped to t%0d r%0d",
           uop_name(
               thread, seq
           ),
           c,
           preg,
           pregs[c][preg].thread,
           pregs[c][preg].tag
           ));
    end else if (pregs[c][preg].state == PregInFlight) begin
      fail($sformatf(
           "%s writes register %0d/%0d, live destination of t%0d seq %0d",
           uop_name(
               thread, seq
           ),
           c,
           preg,
           pregs[c][preg].thread,
           pregs[c][preg].tag
           ));
    end
    if (preg_flush_cycle[c][preg] != 0 && preg_flush_thread[c][preg] != thread &&
        cycle - preg_flush_cycle[c][preg] <= 16) begin
      flush_reuses++;
    end
    preg_flush_cycle[c][preg] = 0;
    pregs[c][preg].state = PregInFlight;
    pregs[c][preg].thread = thread;
    pregs[c][preg].tag = seq;
    entries[thread][seq].dst_known = 1;
    entries[thread][seq].dst = preg;
  endfunction

  // Check flushes and redirects
  function automatic void take_flushes();
    for (int t = 0; t < NumThreads; t++) begin
      flush_t flush;
      redirect_t redirect;
      int unsigned distance;
      bit boundary_is_trap;
      flush = flush_i[t];
      redirect = redirect_i[t];

      if (redirect.valid && fe_accept_i[t] != 0)
        fail($sformatf("thread %0d accepts in a redirect cycle", t));
      if (redirect.valid && !flush.valid && redirect.kind != RedirectResume) begin
        fail($sformatf("redirect kind %0d of thread %0d without a flush", redirect.kind, t));
      end
      // A mispredict left untaken must be killed by a full flush decided by its completion cycle
      if (mispredict_wait[t].valid) begin
        if ((flush.valid && flush.all) || !entries[t][mispredict_wait[t].seq].live) begin
          mispredict_wait[t].valid = 0;
        end else if (cycle >= mispredict_wait_until[t]) begin
          fail($sformatf(
               "mispredict of %s reported in cycle %0d is not taken and no full flush followed",
               uop_name(
                   t, mispredict_wait[t].seq
               ),
               mispredict_wait_until[t] - 3
               ));
          mispredict_wait[t].valid = 0;
        end
      end

      if (!flush.valid) begin
        if (mispredict_due[t].valid && entries[t][mispredict_due[t].seq].live) begin
          mispredict_wait[t] = mispredict_due[t];
          mispredict_wait_until[t] = cycle + 2;
        end
        continue;
      end

      if (trace) begin
        $display("[%0d] TLM flush t%0d all %0d boundary %0d kind %0d pc %h, window %0d..%0d",
                 cycle, t, flush.all, flush.boundary, redirect.kind, redirect.pc, head_seq[t],
                 next_seq[t]);
      end
      flushes[t]++;
      last_event[t] = cycle;
      last_flush[t] = cycle;
      walk_possible[t] = 1;
      if (!redirect.valid) fail($sformatf("flush of thread %0d without a redirect", t));

      // The boundary lies between the oldest live entry and the next sequence number
      boundary_is_trap = flush.all && last_trap[t].valid && cycle - last_trap[t].cycle <= 4 &&
                         flush.boundary == last_trap[t].seq;
      distance = seq_distance(flush.boundary, head_seq[t]);
      if (boundary_is_trap) begin
        distance = 0;
        boundary_head_flushes++;
      end else if (distance > live_count[t]) begin
        fail($sformatf(
             "flush of thread %0d boundary %0d outside the window %0d..%0d",
             t,
             flush.boundary,
             head_seq[t],
             next_seq[t]
             ));
        distance = live_count[t];
      end

      if (!flush.all) begin
        mispredict_flushes[t]++;
        if (redirect.valid && redirect.kind != RedirectMispredict) begin
          fail($sformatf("partial flush of thread %0d with redirect kind %0d", t, redirect.kind));
        end
        if (!mispredict_due[t].valid || mispredict_due[t].seq + 1'b1 != flush.boundary) begin
          fail($sformatf(
               "partial flush of thread %0d boundary %0d without a mispredict of seq %0d in the cycle before",
               t,
               flush.boundary,
               flush.boundary - 1'b1
               ));
        end else if (redirect.valid && redirect.pc != mispredict_due[t].target) begin
          fail($sformatf(
               "mispredict redirect of thread %0d to %h, resolved target %h",
               t,
               redirect.pc,
               mispredict_due[t].target
               ));
        end
      end else begin
        seq_t seq;
        full_flushes[t]++;
        if (redirect.valid && redirect.kind == RedirectMispredict)
          fail("full flush with a mispredict redirect");

        // Everything older than the boundary has completed, it was committed
        seq = head_seq[t];
        for (int n = 0; n < distance; n++) begin
          if (has_port(t, seq) && !entries[t][seq].completed) begin
            fail($sformatf(
                 "full flush of thread %0d boundary %0d leaves uncompleted %s",
                 t,
                 flush.boundary,
                 uop_name(
                     t, seq
                 )
                 ));
          end
          seq++;
        end
        if (distance == 0 && !boundary_is_trap) boundary_head_flushes++;
        else if (!boundary_is_trap) boundary_next_flushes++;

        // Check the reason at the boundary
        if (redirect.valid && redirect.kind == RedirectRefetch) begin
          if (distance >= live_count[t] || !entries[t][flush.boundary].refetch) begin
            fail($sformatf(
                 "refetch flush of thread %0d at seq %0d without a refetch completion",
                 t,
                 flush.boundary
                 ));
          end else if (redirect.pc != entries[t][flush.boundary].uop.pc) begin
            fail($sformatf(
                 "refetch redirect to %h, micro-op pc %h",
                 redirect.pc,
                 entries[t][flush.boundary].uop.pc
                 ));
          end
        end
        if (redirect.valid && redirect.kind == RedirectTrap) begin
          if (redirect.pc != trap_vector_i[t]) begin
            fail($sformatf(
                 "trap redirect of thread %0d to %h, trap vector %h",
                 t,
                 redirect.pc,
                 trap_vector_i[t]
                 ));
          end
          if (!boundary_is_trap && distance < live_count[t] && !irq_i[t] &&
              !entries[t][flush.boundary].uop.exception && !entries[t][flush.boundary].exception &&
              !(last_trap[t].valid && last_trap[t].seq + 1'b1 == flush.boundary)) begin
            fail($sformatf(
                 "trap flush of thread %0d at %s without an exception",
                 t,
                 uop_name(
                     t, flush.boundary
                 )
                 ));
          end
        end
        if (distance < live_count[t]) begin
          last_flush_head[t].valid = 1;
          last_flush_head[t].seq = flush.boundary;
          last_flush_head[t].pc = entries[t][flush.boundary].uop.pc;
          last_flush_head[t].insn = entries[t][flush.boundary].uop.insn;
          last_flush_head[t].cycle = cycle;
        end
      end
      kill_from(t, distance);

      // The trapped micro-op has left the window, the next one takes its number
      if (boundary_is_trap) begin
        head_seq[t] = flush.boundary;
        next_seq[t] = flush.boundary;
        next_sq_idx[t] = entries[t][flush.boundary].sq_idx;
        if (entries[t][flush.boundary].uop.uop_class == UopStore && !entries[t][flush.boundary].uop.exception) begin
          sq_held[t]--;
        end
      end

      // A mispredict reported in this cycle by an older branch is still due
      if (!entries[t][mispredict_now[t].seq].live) mispredict_now[t].valid = 0;
    end
  endfunction

  // The sources of a micro-op are readable when it is presented in the next cycle
  function automatic bit sources_ready(int unsigned thread, seq_t seq);
    entry_t entry;
    entry = entries[thread][seq];
    for (int k = 0; k < 2; k++) begin
      longint source_ready;
      // A producer retired this cycle still sets the ready cycle of its consumer
      if (entry.src_producer[k] == NoProducer) continue;
      source_ready = result_ready(thread, seq_t'(entry.src_producer[k]));
      if (source_ready < 0 || source_ready > cycle + 1) return 0;
    end
    return 1;
  endfunction

  // Kill the youngest entries of a thread from the given position on
  function automatic void kill_from(int unsigned thread, int unsigned position);
    seq_t seq;
    seq = head_seq[thread] + seq_t'(position);
    if (position < live_count[thread]) next_sq_idx[thread] = entries[thread][seq].sq_idx;
    while (live_count[thread] > position) begin
      entry_t entry;
      entry = entries[thread][seq];
      if (entry.dst_known) begin
        int unsigned c;
        c = class_index(entry.dst_class);
        if (pregs[c][entry.dst].state == PregInFlight && pregs[c][entry.dst].thread == thread &&
            pregs[c][entry.dst].tag == seq) begin
          pregs[c][entry.dst].state = PregFree;
          preg_flush_cycle[c][entry.dst] = cycle;
          preg_flush_thread[c][entry.dst] = thread;
        end
      end

      // Count selectable load, multiply and FP micro-ops that a flush kills before issue
      if (entry.issues == 0 && entry.accept_cycle + 2 <= cycle &&
          (entry.uop.uop_class inside {UopLoad, UopMul, UopFp}) && sources_ready(thread, seq)) begin
        flush_ready_kills[thread]++;
      end
      if (entry.uop.uop_class == UopStore && !entry.uop.exception) sq_held[thread]--;
      entries[thread][seq].live = 0;
      entries[thread][seq].killed = 1;
      entries[thread][seq].kill_cycle = cycle;
      if (serial_wait[thread] && serial_seq[thread] == seq) serial_wait[thread] = 0;
      killed[thread]++;
      live_count[thread]--;
      seq++;
    end
    next_seq[thread] = head_seq[thread] + seq_t'(position);
    rebuild_producers(thread);
  endfunction

  // Check the issue ports after the flushes of the same cycle
  function automatic void take_issues();
    for (int p = 0; p < NumIssuePorts; p++) begin
      issue_uop_t uop;
      int unsigned t;
      entry_t entry;
      if (!issue_i[p].valid) continue;
      uop = issue_i[p].uop;
      t   = uop.thread;
      if (!lookup(t, uop.seq, $sformatf("issue on port %0d", p))) continue;
      entry = entries[t][uop.seq];
      last_event[t] = cycle;
      issued[t]++;

      if (!has_port(t, uop.seq))
        fail($sformatf("%s has no port but issues on %0d", uop_name(t, uop.seq), p));
      if (entry.uop.serialize ? p != PortAluBr : !class_on_port(entry.uop.uop_class, p)) begin
        fail($sformatf(
             "%s of class %0d issues on port %0d", uop_name(t, uop.seq), entry.uop.uop_class, p));
      end
      if (uop.uop_class != entry.uop.uop_class || uop.insn != entry.uop.insn) begin
        fail($sformatf(
             "issue of %s shows class %0d insn %h, taken as class %0d insn %h",
             uop_name(
                 t, uop.seq
             ),
             uop.uop_class,
             uop.insn,
             entry.uop.uop_class,
             entry.uop.insn
             ));
      end
      if (p == PortAluBr) begin
        if (uop.pc != entry.uop.pc || uop.pred_npc != entry.uop.pred_npc) begin
          fail($sformatf(
               "issue of %s shows pc %h pred_npc %h", uop_name(t, uop.seq), uop.pc, uop.pred_npc));
        end
      end else if (uop.pc != 0) begin
        fail($sformatf("issue of %s on port %0d shows a non-zero pc", uop_name(t, uop.seq), p));
      end
      if ((p == PortLoad || p == PortStore) && uop.sq_idx != entry.sq_idx) begin
        fail($sformatf(
             "issue of %s store index %0d, expected %0d",
             uop_name(
                 t, uop.seq
             ),
             uop.sq_idx,
             entry.sq_idx
             ));
      end
      if (uop.uop_class == UopDiv && !div_idle_i[t]) begin
        fail($sformatf(
             "divide %s presented while the divider of thread %0d is busy", uop_name(t, uop.seq), t
             ));
      end
      if (p == PortStore && entry.issues != 0)
        fail($sformatf("store %s presented twice", uop_name(t, uop.seq)));
      if (entry.issues != 0 && uop.rob_idx != entry.rob_idx) begin
        fail($sformatf(
             "reissue of %s with rob_idx %0d, first %0d",
             uop_name(
                 t, uop.seq
             ),
             uop.rob_idx,
             entry.rob_idx
             ));
      end

      // Sources name the newest older writer, or the committed map
      for (int k = 0; k < 2; k++) begin
        reg_class_e rclass;
        preg_t tag;
        preg_t expected;
        int unsigned producer;
        rclass = (k == 0) ? uop.src1_class : uop.src2_class;
        tag = (k == 0) ? uop.src1 : uop.src2;
        if (rclass != entry.src_class[k]) begin
          fail($sformatf(
               "issue of %s source %0d class %0d, expected %0d",
               uop_name(
                   t, uop.seq
               ),
               k + 1,
               rclass,
               entry.src_class[k]
               ));
          continue;
        end
        if (rclass == RegNone) continue;
        producer = entry.src_producer[k];
        if (rclass == RegInt && entry.src_arch[k] == 0) begin
          expected = '0;
        end else if (producer != NoProducer && entries[t][producer].live) begin
          if (!entries[t][producer].dst_known) begin
            if (has_port(t, seq_t'(producer))) begin
              fail($sformatf(
                   "issue of %s source %0d before its producer seq %0d was presented",
                   uop_name(
                       t, uop.seq
                   ),
                   k + 1,
                   producer
                   ));
            end
            continue;
          end
          expected = entries[t][producer].dst;
        end else begin
          expected = committed_map[t][class_index(rclass)][entry.src_arch[k]];
        end
        if (tag != expected) begin
          fail($sformatf(
               "issue of %s source %0d (r%0d) reads %0d, expected %0d (producer %s)",
               uop_name(
                   t, uop.seq
               ),
               k + 1,
               entry.src_arch[k],
               tag,
               expected,
               producer == NoProducer ? "committed map" : $sformatf(
                   "seq %0d", producer
               )
               ));
        end
      end

      // Take the destination on the first presentation, keep it on replays
      if (uop.dst_class != entry.dst_class) begin
        fail($sformatf(
             "issue of %s destination class %0d, expected %0d",
             uop_name(
                 t, uop.seq
             ),
             uop.dst_class,
             entry.dst_class
             ));
      end else if (entry.dst_class != RegNone) begin
        if (!entry.dst_known) claim_dst(t, uop.seq, uop.dst);
        else if (uop.dst != entry.dst) begin
          fail($sformatf(
               "reissue of %s with destination %0d, first %0d",
               uop_name(
                   t, uop.seq
               ),
               uop.dst,
               entry.dst
               ));
        end
      end

      if (entry.issues == 0) begin
        if (cycle < entry.accept_cycle + 3) begin
          fail($sformatf(
               "%s presented %0d cycles after R1, the earliest is R2+2",
               uop_name(
                   t, uop.seq
               ),
               cycle - entry.accept_cycle
               ));
        end
        measure_progress(t, uop.seq);
        entries[t][uop.seq].first_issue = cycle;
        entries[t][uop.seq].rob_idx = uop.rob_idx;
      end
      replay_presented(t, uop.seq, p);
      entries[t][uop.seq].issues++;
      entries[t][uop.seq].last_issue = cycle;
      entries[t][uop.seq].last_port  = p;
      if (p == PortLoad) begin
        load_expect[0].valid = 1;
        load_expect[0].thread = thread_t'(t);
        load_expect[0].seq = uop.seq;
      end
    end
  endfunction

  // Wait of a micro-op that issued as the oldest unissued of its thread
  function automatic void measure_progress(int unsigned thread, seq_t seq);
    longint ready;
    longint oldest_since;
    entry_t entry;
    entry = entries[thread][seq];
    ready = entry.accept_cycle + 3;
    for (int k = 0; k < 2; k++) begin
      longint source_ready;
      // A producer retired this cycle still sets the ready cycle of its consumer
      if (entry.src_producer[k] == NoProducer) continue;
      source_ready = result_ready(thread, seq_t'(entry.src_producer[k]));
      if (source_ready < 0) return;
      if (source_ready > ready) ready = source_ready;
    end
    if (entry.uop.uop_class == UopDiv && last_div_busy[thread] + 1 > ready)
      ready = last_div_busy[thread] + 1;

    // Older micro-ops that still wait make this one not the oldest
    advance_unissued(thread);
    if (unissued_seq[thread] != seq) return;
    oldest_since = (unissued_since[thread] > ready) ? unissued_since[thread] : ready;
    if (entry.uop.serialize) return;
    progress_samples++;
    if (cycle < oldest_since) return;
    if (cycle - oldest_since > max_wait) max_wait = int'(cycle - oldest_since);
    if (cycle - oldest_since > thread_max_wait[thread])
      thread_max_wait[thread] = int'(cycle - oldest_since);
    replay_progress_sample(thread, int'(cycle - oldest_since));
    if (cycle - oldest_since > ProgressBound) begin
      fail($sformatf(
           "oldest ready %s waited %0d cycles (bound %0d)",
           uop_name(
               thread, seq
           ),
           cycle - oldest_since,
           ProgressBound
           ));
    end
  endfunction

  function automatic entry_t empty_entry();
    entry_t entry;
    entry.live = 0;
    entry.killed = 0;
    entry.uop = '0;
    entry.accept_cycle = 0;
    entry.kill_cycle = 0;
    entry.sq_idx = '0;
    entry.dst_class = RegNone;
    entry.src_class[0] = RegNone;
    entry.src_class[1] = RegNone;
    entry.src_arch[0] = '0;
    entry.src_arch[1] = '0;
    entry.src_producer[0] = NoProducer;
    entry.src_producer[1] = NoProducer;
    entry.issues = 0;
    entry.completions = 0;
    entry.first_issue = 0;
    entry.last_issue = 0;
    entry.last_port = 0;
    entry.rob_idx = '0;
    entry.dst_known = 0;
    entry.dst = '0;
    entry.completed = 0;
    entry.cpl_cycle = 0;
    entry.cpl_port = 0;
    entry.exception = 0;
    entry.cause = '0;
    entry.refetch = 0;
    entry.mispredict = 0;
    entry.target = '0;
    entry.data_ready = 0;
    entry.status_seen = 0;
    entry.last_status = LoadHit;
    return entry;
  endfunction

  // Move past the micro-ops that were presented or need no port
  function automatic void advance_unissued(int unsigned thread);
    if (seq_distance(unissued_seq[thread], head_seq[thread]) > live_count[thread]) begin
      unissued_seq[thread] = head_seq[thread];
    end
    while (unissued_seq[thread] != next_seq[thread]) begin
      seq_t seq;
      seq = unissued_seq[thread];
      if (has_port(thread, seq)) begin
        if (entries[thread][seq].issues == 0) break;
        if (entries[thread][seq].first_issue + 1 > unissued_since[thread]) begin
          unissued_since[thread] = entries[thread][seq].first_issue + 1;
        end
      end
      unissued_seq[thread] = seq + 1'b1;
    end
  endfunction

  // Take the accepted prefix of each group
  function automatic void take_accepts();
    int unsigned accepting;
    accepting = 0;
    if (cycles_since_reset == 1 && fe_valid_i != '0) first_cycle_offers++;
    for (int t = 0; t < NumThreads; t++) begin
      int unsigned count;
      int unsigned branches;
      count = fe_accept_i[t];
      if (count == 0) continue;
      accepting++;
      last_event[t] = cycle;
      walk_possible[t] = 0;
      if (!fe_valid_i[t]) fail($sformatf("thread %0d accepts %0d without a group", t, count));
      if (count > fe_count_i[t] || count > Width)
        fail($sformatf("thread %0d accepts %0d of %0d", t, count, fe_count_i[t]));
      if (cycles_since_reset == 1)
        fail($sformatf("thread %0d accepts in the first cycle after reset", t));
      if (flush_i[t].valid) fail($sformatf("thread %0d accepts in its flush cycle", t));
      if (count > Width) count = Width;
      if (!fe_valid_i[t]) continue;

      branches = 0;
      for (int i = 0; i < count; i++) begin
        fe_uop_t uop;
        seq_t seq;
        uop = fe_group_i[t][i];
        seq = next_seq[t];
        if (uop.branch) branches++;
        // A front-end exception ignores its serialize flag
        if (uop.serialize && !uop.exception) begin
          if (count != 1)
            fail($sformatf("serializing pc %h taken in a group of %0d", uop.pc, count));
          check_serialize_alone(t, uop.pc);
        end
        if (live_count[t] >= SeqHalf) begin
          fail($sformatf("thread %0d has more than %0d micro-ops in flight", t, SeqHalf));
        end
        if (live_count[t] != 0 && entries[t][seq-1'b1].uop.serialize &&
            !entries[t][seq-1'b1].uop.exception && !serial_wait[t]) begin
          serial_wait[t] = 1;
          serial_seq[t] = seq - 1'b1;
          serial_accept[t] = cycle;
        end

        if (trace)
          $display("[%0d] TLM take t%0d seq %0d pc %h insn %h", cycle, t, seq, uop.pc, uop.insn);
        entries[t][seq] = empty_entry();
        entries[t][seq].live = 1;
        entries[t][seq].uop = uop;
        entries[t][seq].accept_cycle = cycle;
        entries[t][seq].sq_idx = next_sq_idx[t];
        entries[t][seq].dst_class = renamed_dst(uop);
        entries[t][seq].src_class[0] = uop.src1_class;
        entries[t][seq].src_class[1] = uop.src2_class;
        entries[t][seq].src_arch[0] = uop.src1;
        entries[t][seq].src_arch[1] = uop.src2;
        entries[t][seq].src_producer[0] =
            (uop.src1_class == RegNone) ? NoProducer : producer_map[t][class_index(uop.src1_class)][
            uop.src1];
        entries[t][seq].src_producer[1] =
            (uop.src2_class == RegNone) ? NoProducer : producer_map[t][class_index(uop.src2_class)][
            uop.src2];
        if (uop.src1_class == RegInt && uop.src1 == 0) entries[t][seq].src_producer[0] = NoProducer;
        if (uop.src2_class == RegInt && uop.src2 == 0) entries[t][seq].src_producer[1] = NoProducer;
        if (entries[t][seq].dst_class != RegNone) begin
          producer_map[t][class_index(uop.dst_class)][uop.dst] = seq;
        end

        // Count stores taken and not released
        if (uop.uop_class == UopStore && !uop.exception) begin
          next_sq_idx[t]++;
          sq_held[t]++;
          if (sq_held[t] > SqEntries) begin
            fail($sformatf(
                 "thread %0d holds %0d stores, store queue has %0d", t, sq_held[t], SqEntries));
          end
        end
        replay_take(t, seq);
        if (uop.branch) cp_take(t, seq);
        next_seq[t] = seq + 1'b1;
        live_count[t]++;
        accepted[t]++;
      end
      if (branches > 1) fail($sformatf("thread %0d takes %0d branches in one group", t, branches));
    end
    if (accepting > 1) fail($sformatf("%0d threads accept in one cycle", accepting));
  endfunction

  // A serializing micro-op finds its thread empty apart from committed work
  function automatic void check_serialize_alone(int unsigned thread, xlen_t pc);
    seq_t seq;
    seq = head_seq[thread];
    for (int n = 0; n < live_count[thread]; n++) begin
      if (has_port(thread, seq) && !entries[thread][seq].completed) begin
        fail($sformatf("serializing pc %h taken while %s is in flight", pc, uop_name(thread, seq)));
        return;
      end
      seq++;
    end
  endfunction

  // Store queue releases
  function automatic void take_releases();
    for (int t = 0; t < NumThreads; t++) begin
      if (!sq_release_i[t]) continue;
      sq_held[t]--;
      if (sq_held[t] < 0) begin
        fail($sformatf("store release of thread %0d with no store held", t));
        sq_held[t] = 0;
      end
    end
  endfunction

  // Replay state of one micro-op, kept beside its entry
  typedef struct {
    bit           cone;
    bit           status_pending;
    bit           status_applied;
    load_status_e status;
    bit           reissue_allowed;
  } replay_entry_t;

  // Load status seen in S+4, applied in S+5 unless a flush kills the load
  typedef struct {
    bit           valid;
    thread_t      thread;
    seq_t         seq;
    load_status_e status;
    longint       presented;
    longint       accepted;
    int unsigned  drop_bound;
    bit           throttled;
  } replay_status_t;

  localparam int unsigned ReplayHistory = 8;
  localparam int unsigned CountLag = 6;
  localparam int unsigned StormWindow = 32;

  replay_entry_t  replay_entries         [NumThreads] [SeqSpace];
  replay_status_t replay_seen;
  replay_status_t replay_due;
  int unsigned    replay_threshold;
  int unsigned    replay_decay;
  longint         replay_hits            [NumThreads];
  longint         replay_misses          [NumThreads];
  longint         replay_conflicts       [NumThreads];
  longint         replay_ignored         [NumThreads];
  longint         replay_drop_bound      [NumThreads];
  longint         replay_conflict_history[NumThreads] [ReplayHistory];
  bit             replay_sure_history    [NumThreads] [ReplayHistory];
  longint         replay_last_event      [NumThreads];
  bit             replay_status_known    [NumThreads];
  logic    [31:0] replay_status_replayed [NumThreads];
  logic    [31:0] replay_status_issued   [NumThreads];
  longint         replay_status_throttled[NumThreads];
  longint         replay_sure_cycles     [NumThreads];
  longint         replay_reissues;
  longint         replay_throttled_loads;
  longint         replay_two_apart       [4];
  longint         replay_load_cycle      [NumThreads];
  bit             replay_load_throttled  [NumThreads];
  seq_t           replay_load_seq        [NumThreads];
  bit             replay_watch_valid     [NumThreads];
  seq_t           replay_watch_seq       [NumThreads];
  longint         storm_samples;
  int unsigned    storm_max_wait;
  int unsigned    storm_thread_max_wait  [NumThreads];

  // Read the throttle settings that the testbench writes after reset
  function automatic void replay_settings();
    if (!$value$plusargs("replay_threshold=%d", replay_threshold)) replay_threshold = 24;
    if (!$value$plusargs("replay_decay=%d", replay_decay)) replay_decay = 16;
    if (replay_decay == 0) replay_decay = 1;
    replay_reissues = 0;
    replay_throttled_loads = 0;
    for (int k = 0; k < 4; k++) replay_two_apart[k] = 0;
    storm_samples = 0;
    storm_max_wait = 0;
    for (int t = 0; t < NumThreads; t++) begin
      storm_thread_max_wait[t] = 0;
      replay_hits[t] = 0;
      replay_misses[t] = 0;
      replay_conflicts[t] = 0;
      replay_ignored[t] = 0;
      replay_status_throttled[t] = 0;
      replay_sure_cycles[t] = 0;
    end
  endfunction

  // Clear the replay state with the engine
  function automatic void replay_reset();
    replay_seen.valid = 0;
    replay_due.valid  = 0;
    for (int t = 0; t < NumThreads; t++) begin
      replay_drop_bound[t] = 0;
      replay_last_event[t] = -StormWindow - 1;
      replay_status_known[t] = 0;
      replay_load_cycle[t] = -10;
      replay_load_throttled[t] = 0;
      replay_watch_valid[t] = 0;
      for (int h = 0; h < ReplayHistory; h++) begin
        replay_conflict_history[t][h] = 0;
        replay_sure_history[t][h] = 0;
      end
    end
  endfunction

  // Prove the throttle from the ports, the level being at least the conflicts less every decay
  function automatic bit replay_sure_throttled(int unsigned thread);
    longint decays;
    decays = (issued[thread] + 6 * NumIssuePorts) / replay_decay;
    return replayed[thread] - decays > longint'(replay_threshold);
  endfunction

  // Throttle state at the end of an earlier cycle, from the history
  function automatic bit replay_sure_at(int unsigned thread, longint at);
    if (at < 0 || cycle - at >= ReplayHistory || at >= cycle) return 0;
    return replay_sure_history[thread][at%ReplayHistory];
  endfunction

  // A new micro-op joins the union of cones through any producer in it
  function automatic void replay_take(int unsigned thread, seq_t seq);
    replay_entries[thread][seq].cone = 0;
    replay_entries[thread][seq].status_pending = 0;
    replay_entries[thread][seq].status_applied = 0;
    replay_entries[thread][seq].status = LoadHit;
    replay_entries[thread][seq].reissue_allowed = 0;
    for (int k = 0; k < 2; k++) begin
      int unsigned producer;
      producer = entries[thread][seq].src_producer[k];
      if (producer == NoProducer || !entries[thread][producer].live) continue;
      if (replay_entries[thread][producer].cone) replay_entries[thread][seq].cone = 1;
    end
  endfunction

  // Count the direct consumers that a dropped issue can hit
  function automatic int unsigned replay_consumers(int unsigned thread, seq_t load,
                                                   longint presented);
    int unsigned count;
    seq_t seq;
    count = 0;
    seq = load + 1'b1;
    for (int n = seq_distance(load, head_seq[thread]) + 1; n < live_count[thread]; n++) begin
      if (entries[thread][seq].live && has_port(thread, seq) && entries[thread][seq].issues == 0 &&
          entries[thread][seq].accept_cycle <= presented + 2 &&
          (entries[thread][seq].src_producer[0] == load ||
           entries[thread][seq].src_producer[1] == load)) begin
        count++;
      end
      seq++;
    end
    return (count > NumIssuePorts) ? NumIssuePorts : count;
  endfunction

  // Remember the status of S+4 for the next cycle
  function automatic void replay_status_seen();
    int unsigned t;
    replay_seen.valid = 0;
    if (!load_status_i.valid || load_status_i.thread >= NumThreads) return;
    t = load_status_i.thread;
    if (!entries[t][load_status_i.seq].live) return;
    replay_seen.valid = 1;
    replay_seen.thread = load_status_i.thread;
    replay_seen.seq = load_status_i.seq;
    replay_seen.status = load_status_i.status;
    replay_seen.presented = entries[t][load_status_i.seq].last_issue;
    replay_seen.accepted = entries[t][load_status_i.seq].accept_cycle;
    replay_seen.throttled = replay_sure_at(t, replay_seen.presented - 2);
    replay_seen.drop_bound = 0;
    if (load_status_i.status != LoadHit && !replay_seen.throttled) begin
      replay_seen.drop_bound = replay_consumers(t, load_status_i.seq, replay_seen.presented);
    end
  endfunction

  // Apply the status of S+4 after the flushes of S+5
  function automatic void replay_apply();
    int unsigned t;
    seq_t seq;
    if (!replay_due.valid) return;
    t = replay_due.thread;
    seq = replay_due.seq;
    // A killed load's number can already belong to a new micro-op
    if (!entries[t][seq].live || entries[t][seq].accept_cycle != replay_due.accepted) begin
      replay_ignored[t]++;
      return;
    end
    if (!replay_entries[t][seq].status_pending) begin
      fail($sformatf("status of %s without a pending presentation", uop_name(t, seq)));
    end
    if (replay_watch_valid[t] && replay_watch_seq[t] == seq) begin
      replay_two_apart[replay_due.status]++;
      replay_watch_valid[t] = 0;
    end
    replay_entries[t][seq].status_pending = 0;
    replay_entries[t][seq].status_applied = 1;
    replay_entries[t][seq].status = replay_due.status;
    if (replay_due.status == LoadHit) begin
      replay_hits[t]++;
      return;
    end

    // Widen the union of cones from the load to everything younger that reads it
    replay_last_event[t] = cycle;
    replay_drop_bound[t] += replay_due.drop_bound;
    replay_entries[t][seq].cone = 1;
    if (replay_due.status == LoadConflict) begin
      replay_entries[t][seq].reissue_allowed = 1;
      replay_conflicts[t]++;
      replayed[t]++;
    end else begin
      replay_misses[t]++;
    end
    seq++;
    for (int n = seq_distance(seq, head_seq[t]); n < live_count[t]; n++) begin
      for (int k = 0; k < 2; k++) begin
        int unsigned producer;
        producer = entries[t][seq].src_producer[k];
        if (producer == NoProducer || !entries[t][producer].live) continue;
        if (replay_entries[t][producer].cone) replay_entries[t][seq].cone = 1;
      end
      seq++;
    end
  endfunction

  // Check a presentation against the replay rules before it is counted
  function automatic void replay_presented(int unsigned thread, seq_t seq, int unsigned port);
    entry_t entry;
    entry = entries[thread][seq];

    // Only a load whose conflict was applied comes back, from S+7
    if (entry.issues != 0) begin
      replay_reissues++;
      if (entry.uop.uop_class == UopLoad && replay_entries[thread][seq].reissue_allowed) begin
        if (cycle < entry.last_issue + 6) begin
          fail($sformatf(
               "conflicted load %s presented again %0d cycles after its last presentation, the earliest is S+7",
               uop_name(
                   thread, seq
               ),
               cycle - entry.last_issue
               ));
        end
      end else if (!replay_entries[thread][seq].cone) begin
        fail($sformatf(
             "reissue of %s on port %0d outside the cones of the loads that missed or conflicted",
             uop_name(
                 thread, seq
             ),
             port
             ));
      end else begin
        fail($sformatf(
             "%s presented again on port %0d, only a conflicted load is presented twice",
             uop_name(
                 thread, seq
             ),
             port
             ));
      end
    end
    replay_entries[thread][seq].reissue_allowed = 0;
    replay_entries[thread][seq].status_pending = (port == PortLoad);
    replay_entries[thread][seq].status_applied = 0;

    // Check that a source load has data, and that a throttled dependent waits for S+7
    for (int k = 0; k < 2; k++) begin
      int unsigned producer;
      entry_t load;
      replay_entry_t state;
      producer = entry.src_producer[k];
      if (producer == NoProducer || !entries[thread][producer].live) continue;
      load = entries[thread][producer];
      state = replay_entries[thread][producer];
      if (load.uop.uop_class != UopLoad || !has_port(thread, seq_t'(producer))) continue;
      if (load.completed && load.cpl_port == CplRefill) continue;
      if (state.status_applied && state.status != LoadHit) begin
        fail($sformatf(
             "%s presented while its source load seq %0d has a %s applied and no refill",
             uop_name(
                 thread, seq
             ),
             producer,
             state.status == LoadMiss ? "miss" : "conflict"
             ));
      end else if (load.issues != 0 && cycle <= load.last_issue + 5 &&
                   replay_sure_at(thread, cycle - 3)) begin
        fail($sformatf(
             "%s of replay-throttled thread %0d presented %0d cycles after its source load seq %0d, the earliest is S+7",
             uop_name(
                 thread, seq
             ),
             thread,
             cycle - load.last_issue,
             producer
             ));
      end
    end

    // Cover a throttled load and another thread's load two cycles apart
    if (port == PortLoad) begin
      bit throttled;
      throttled = replay_sure_at(thread, cycle - 2);
      if (throttled) replay_throttled_loads++;
      for (int other = 0; other < NumThreads; other++) begin
        if (other == thread || replay_load_cycle[other] != cycle - 2) continue;
        if (replay_load_throttled[other] && !throttled) begin
          replay_watch_valid[other] = 1;
          replay_watch_seq[other] = replay_load_seq[other];
        end
      end
      replay_load_cycle[thread] = cycle;
      replay_load_seq[thread] = seq;
      replay_load_throttled[thread] = throttled;
    end
  endfunction

  // Check the replayed counts of the status port against what the ports show
  function automatic void replay_check_counts();
    for (int t = 0; t < NumThreads; t++) begin
      thread_status_t status;
      longint lagged;
      status = status_i[t];
      lagged = (cycle >= CountLag) ? replay_conflict_history[t][(cycle-CountLag)%ReplayHistory] : 0;
      if (replay_status_known[t]) begin
        if (status.replayed < replay_status_replayed[t] || status.issued < replay_status_issued[t]) begin
          fail($sformatf(
               "thread %0d counters fall from issued %0d replayed %0d to %0d, %0d",
               t,
               replay_status_issued[t],
               replay_status_replayed[t],
               status.issued,
               status.replayed
               ));
        end else if (status.replayed - replay_status_replayed[t] > NumIssuePorts + 1) begin
          fail($sformatf(
               "thread %0d replayed count rises by %0d in one cycle",
               t,
               status.replayed - replay_status_replayed[t]
               ));
        end
      end
      if (longint'(status.replayed) > replayed[t] + replay_drop_bound[t]) begin
        fail($sformatf(
             "thread %0d replayed count %0d above its %0d applied conflicts and at most %0d dropped issues",
             t,
             status.replayed,
             replayed[t],
             replay_drop_bound[t]
             ));
        replay_drop_bound[t] = longint'(status.replayed) - replayed[t];
      end
      if (longint'(status.replayed) < lagged) begin
        fail($sformatf(
             "thread %0d replayed count %0d below its %0d conflicts applied %0d cycles ago",
             t,
             status.replayed,
             lagged,
             CountLag
             ));
      end
      replay_status_known[t] = 1;
      replay_status_replayed[t] = status.replayed;
      replay_status_issued[t] = status.issued;
      if (status.replay_throttled) replay_status_throttled[t]++;
    end
  endfunction

  // Keep the history of each cycle and pass the status on to S+5
  function automatic void replay_end_cycle();
    for (int t = 0; t < NumThreads; t++) begin
      replay_conflict_history[t][cycle%ReplayHistory] = replayed[t];
      replay_sure_history[t][cycle%ReplayHistory] = replay_sure_throttled(t);
      if (replay_sure_history[t][cycle%ReplayHistory]) replay_sure_cycles[t]++;
    end
    replay_due = replay_seen;
    replay_seen.valid = 0;
  endfunction

  // Record the progress wait of a thread while another thread replays
  function automatic void replay_progress_sample(int unsigned thread, int unsigned wait_cycles);
    bit storm;
    storm = 0;
    for (int t = 0; t < NumThreads; t++) begin
      if (t != thread && cycle - replay_last_event[t] <= StormWindow) storm = 1;
    end
    if (!storm) return;
    storm_samples++;
    if (wait_cycles > storm_max_wait) storm_max_wait = wait_cycles;
    if (wait_cycles > storm_thread_max_wait[thread]) storm_thread_max_wait[thread] = wait_cycles;
  endfunction

  // Replay figures for the end-of-test summary
  function automatic void replay_report();
    for (int t = 0; t < NumThreads; t++) begin
      if (accepted[t] == 0) continue;
      $display(
          "TLM replay thread %0d: hits %0d misses %0d conflicts %0d ignored %0d, status replayed %0d, dropped issues at most %0d, throttled from the ports %0d cycles, status throttled %0d cycles",
          t, replay_hits[t], replay_misses[t], replay_conflicts[t], replay_ignored[t], replay_status_replayed[t],
          replay_drop_bound[t], replay_sure_cycles[t], replay_status_throttled[t]);
    end
    $display("TLM replay: %0d presentations again, %0d throttled loads, throttled loads followed by another thread's load two cycles later: %0d hit, %0d missed, %0d conflicted",
             replay_reissues, replay_throttled_loads, replay_two_apart[LoadHit],
             replay_two_apart[LoadMiss], replay_two_apart[LoadConflict]);
    $display("TLM progress while another thread replays: %0d samples, longest wait %0d cycles (bound %0d)",
             storm_samples, storm_max_wait, ProgressBound);
    for (int t = 0; t < NumThreads; t++) begin
      if (accepted[t] == 0) continue;
      $display("TLM progress while another thread replays, thread %0d: longest wait %0d cycles", t,
               storm_thread_max_wait[t]);
    end
  endfunction

  // Check pool bounds every cycle and exact counts of quiet threads
  function automatic void check_status();
    int unsigned rob_total;
    int unsigned iq0_total;
    int unsigned iq1_total;
    int unsigned mq_total;
    int unsigned fq_total;
    int unsigned int_total;
    int unsigned fp_total;
    rob_total = 0;
    iq0_total = 0;
    iq1_total = 0;
    mq_total  = 0;
    fq_total  = 0;
    int_total = 0;
    fp_total  = 0;
    for (int t = 0; t < NumThreads; t++) begin
      thread_status_t status;
      int unsigned int_live;
      int unsigned fp_live;
      seq_t seq;
      status = status_i[t];
      rob_total += status.rob_count;
      iq0_total += status.iq0_count;
      iq1_total += status.iq1_count;
      mq_total += status.mq_count;
      fq_total += status.fq_count;
      int_total += status.int_regs;
      fp_total += status.fp_regs;

      if (walk_possible[t] && cycle - last_flush[t] > WalkWindow) walk_possible[t] = 0;
      drained_o[t] = (live_count[t] == 0) && (cycle - last_event[t] >= QuietCycles) && !walk_possible[t];
      if (cycle - last_event[t] < QuietCycles || walk_possible[t]) continue;

      // Compare the counts of a quiet thread
      int_live = 0;
      fp_live = 0;
      seq = head_seq[t];
      for (int n = 0; n < live_count[t]; n++) begin
        if (entries[t][seq].dst_class == RegInt) int_live++;
        if (entries[t][seq].dst_class == RegFp) fp_live++;
        seq++;
      end
      stable_checks++;
      if (status.rob_count != live_count[t] || status.int_regs != int_live || status.fp_regs != fp_live) begin
        fail($sformatf(
             "thread %0d quiet with rob %0d int %0d fp %0d, model has %0d, %0d, %0d",
             t,
             status.rob_count,
             status.int_regs,
             status.fp_regs,
             live_count[t],
             int_live,
             fp_live
             ));
        last_event[t] = cycle;
      end
      if (status.retired != 32'(retired_insns[t]) || status.issued != 32'(issued[t])) begin
        fail($sformatf(
             "thread %0d quiet with retired %0d issued %0d, model has %0d, %0d",
             t,
             status.retired,
             status.issued,
             retired_insns[t],
             issued[t]
             ));
        last_event[t] = cycle;
      end
      if (live_count[t] == 0) begin
        drain_checks++;
        if (status.iq0_count != 0 || status.iq1_count != 0 || status.mq_count != 0 || status.fq_count != 0) begin
          fail($sformatf(
               "thread %0d drained with queue entries %0d %0d %0d %0d",
               t,
               status.iq0_count,
               status.iq1_count,
               status.mq_count,
               status.fq_count
               ));
          last_event[t] = cycle;
        end
        if (sq_held[t] != 0 && cycle - last_event[t] > 200) begin
          fail($sformatf("thread %0d drained with %0d stores never released", t, sq_held[t]));
          last_event[t] = cycle;
        end
      end
    end
    if (rob_total > RobEntries || iq0_total > Iq0Entries || iq1_total > Iq1Entries ||
        mq_total > MqEntries || fq_total > FqEntries || int_total > IntSpare || fp_total > FpSpare) begin
      fail($sformatf(
           "status counts beyond the pools: rob %0d iq %0d %0d mq %0d fq %0d int %0d fp %0d",
           rob_total,
           iq0_total,
           iq1_total,
           mq_total,
           fq_total,
           int_total,
           fp_total
           ));
    end
    if (int_total > max_int_inflight) max_int_inflight = int_total;
    if (fp_total > max_fp_inflight) max_fp_inflight = fp_total;
    if (rob_total > max_rob_total) max_rob_total = rob_total;
  endfunction

  // Checkpoints held, from the rename rule
  //
  // A branch takes a checkpoint in R2 when its thread holds fewer than its limit
  // and one of the 24 is free. The limit is eight, and in static mode the
  // checkpoints divided among the threads (six in the full build), at most eight.
  // The ports show when a checkpoint is given back (the
  // completion of a correct branch, a flush) but not the cycle from which rename
  // can reuse it, so a checkpoint released up to CpReuseSlack cycles before R2
  // may still count as held. A branch whose count falls in that range holds a
  // checkpoint maybe.
  localparam int unsigned CpReuseSlack = 3;
  localparam byte CpNone = 0;
  localparam byte CpHeld = 1;
  localparam byte CpMaybe = 2;

  typedef struct {
    seq_t   seq;
    byte    state;
    longint released;
  } cp_holder_t;

  // A mispredict of a branch that may hold a checkpoint, and so pauses its thread's walk-back
  typedef struct {
    longint cycle;
    seq_t   seq;
    byte    state;
    bit     ignored;
  } walk_pause_t;

  cp_holder_t  cp_holders    [NumThreads][$];
  byte         cp_state      [NumThreads] [SeqSpace];
  walk_pause_t walk_pauses   [NumThreads][$];
  longint      cp_counts     [3];

  // Static mode from the MODE writes completed at the APB port
  localparam logic [11:0] AddrMode = 12'h008;
  localparam int unsigned StaticCheckpoints =
      (NumCheckpoints / NumThreads < MaxCheckpointsPerThread) ? NumCheckpoints / NumThreads :
      MaxCheckpointsPerThread;
  localparam longint ModeSettle = 2;

  bit          mode_static;
  bit          mode_static_before;
  longint      mode_written_at;
  longint      cover_static_cp_limit;

  // Mispredicts whose killed entries left as a restore or a walk-back, per thread
  longint      recovery_restores  [NumThreads];
  longint      recovery_walks     [NumThreads];
  longint      recovery_checked;

  function automatic int unsigned cp_limit(bit static_mode);
    return static_mode ? StaticCheckpoints : MaxCheckpointsPerThread;
  endfunction

  // Follow MODE. A new mode applies to groups taken in R1 from the second cycle after the
  // access phase, and the cycles around it take either limit.
  function automatic void take_apb();
    if (!(apb_psel_i && apb_penable_i && apb_pready_i && apb_pwrite_i && !apb_pslverr_i)) return;
    if (apb_paddr_i != AddrMode || apb_pwdata_i[0] == mode_static) return;
    mode_static_before = mode_static;
    mode_static = apb_pwdata_i[0];
    mode_written_at = cycle;
  endfunction

  // Branches of a thread in flight that have not completed
  function automatic int unsigned unresolved_branches(int unsigned t);
    int unsigned count;
    seq_t seq;
    count = 0;
    seq = head_seq[t];
    for (int n = 0; n < int'(live_count[t]); n++) begin
      if (entries[t][seq].uop.branch && !entries[t][seq].killed && !entries[t][seq].completed)
        count++;
      seq++;
    end
    return count;
  endfunction

  function automatic void cp_reset();
    for (int t = 0; t < NumThreads; t++) begin
      cp_holders[t].delete();
      walk_pauses[t].delete();
      for (int s = 0; s < SeqSpace; s++) cp_state[t][s] = CpNone;
    end
  endfunction

  // Checkpoint of a branch taken in R1 of this cycle, decided in R2
  function automatic void cp_take(int unsigned t, seq_t seq);
    longint r2;
    int unsigned lower_own;
    int unsigned upper_own;
    int unsigned lower_all;
    int unsigned upper_all;
    int unsigned limit_low;
    int unsigned limit_high;
    byte state;
    r2 = cycle + 1;
    limit_low = cp_limit(mode_static);
    limit_high = limit_low;
    if (cycle <= mode_written_at + ModeSettle) begin
      if (cp_limit(mode_static_before) < limit_low) limit_low = cp_limit(mode_static_before);
      if (cp_limit(mode_static_before) > limit_high) limit_high = cp_limit(mode_static_before);
    end
    lower_own = 0;
    upper_own = 0;
    lower_all = 0;
    upper_all = 0;
    for (int u = 0; u < NumThreads; u++) begin
      foreach (cp_holders[u][h]) begin
        cp_holder_t holder;
        holder = cp_holders[u][h];
        if (holder.released < 0 || r2 <= holder.released + CpReuseSlack) begin
          upper_all++;
          if (u == int'(t)) upper_own++;
        end
        if (holder.state == CpHeld && (holder.released < 0 || r2 <= holder.released)) begin
          lower_all++;
          if (u == int'(t)) lower_own++;
        end
      end
    end
    if (upper_own < limit_low && upper_all < NumCheckpoints) state = CpHeld;
    else if (lower_own >= limit_high || lower_all >= NumCheckpoints) state = CpNone;
    else state = CpMaybe;
    if (state == CpNone && limit_high < MaxCheckpointsPerThread && lower_own >= limit_high &&
        lower_all < NumCheckpoints)
      cover_static_cp_limit++;
    cp_state[t][seq] = state;
    cp_counts[state]++;
    if (state != CpNone) cp_holders[t].push_back('{seq: seq, state: state, released: -1});
  endfunction

  // Give back the checkpoint of one branch
  function automatic void cp_leave(int unsigned t, seq_t seq, longint at);
    foreach (cp_holders[t][h]) begin
      if (cp_holders[t][h].seq == seq && cp_holders[t][h].released < 0) cp_holders[t][h].released = at;
    end
  endfunction

  // ALU/BR completion: a correct branch releases its checkpoint in the next cycle,
  // a mispredict of a branch with one pauses a walk-back of its thread
  function automatic void cp_complete(int unsigned t, seq_t seq, bit mispredict);
    if (!entries[t][seq].live || cp_state[t][seq] == CpNone) return;
    if (!mispredict) begin
      cp_leave(t, seq, cycle + 1);
      return;
    end
    walk_pauses[t].push_back('{cycle: cycle, seq: seq, state: cp_state[t][seq], ignored: 0});
  endfunction

  // A flush of this cycle releases the checkpoints it kills and ignores the
  // mispredicts that a flush decided before them kills
  function automatic void cp_flush(int unsigned t);
    longint decided;
    decided = flush_i[t].all ? cycle - 3 : cycle - 1;
    foreach (cp_holders[t][h]) begin
      seq_t seq;
      seq = cp_holders[t][h].seq;
      if (cp_holders[t][h].released >= 0) continue;
      if (flush_i[t].all || seq_t'(seq - flush_i[t].boundary) < seq_t'(SeqHalf) ||
          seq_t'(seq + 1'b1) == flush_i[t].boundary)
        cp_holders[t][h].released = cycle;
    end
    foreach (walk_pauses[t][k]) begin
      if (walk_pauses[t][k].cycle <= decided) continue;
      if (flush_i[t].all || seq_t'(walk_pauses[t][k].seq - flush_i[t].boundary) < seq_t'(SeqHalf))
        walk_pauses[t][k].ignored = 1;
    end

    // Forget what no count can still depend on
    while (cp_holders[t].size() != 0 && cp_holders[t][0].released >= 0 &&
           cp_holders[t][0].released + CpReuseSlack + 2 < cycle)
      void'(cp_holders[t].pop_front());
    while (walk_pauses[t].size() != 0 && walk_pauses[t][0].cycle + longint'(WalkerDepth / 2) < cycle)
      void'(walk_pauses[t].pop_front());
  endfunction

  // A full flush within three cycles of the commit of a store, which the retire
  // port shows two cycles after the commit
  function automatic void store_flush_cover(int unsigned t);
    longint gap;
    if (!flush_i[t].all || last_store_retire[t] < 0) return;
    gap = cycle - (last_store_retire[t] - 2);
    if (gap < store_flush_gap_min) store_flush_gap_min = gap;
    if (gap <= 3) cover_store_flush_next++;
    if (gap <= 2) cover_store_flush_before_retire++;
  endfunction

  // Pause of t's walk-back in a cycle: none, certain or possible
  function automatic byte walk_pause_at(int unsigned t, longint at);
    byte state;
    state = CpNone;
    foreach (walk_pauses[t][k]) begin
      if (walk_pauses[t][k].cycle != at || walk_pauses[t][k].ignored) continue;
      if (walk_pauses[t][k].state == CpHeld || state == CpNone) state = walk_pauses[t][k].state;
    end
    return state;
  endfunction

  // Status timing check
  //
  // rob_count of cycle Y is compared in Y+2, the first cycle in which the retire
  // port has shown every commit up to Y. The register counts are compared one
  // cycle late and checked again, cycle by cycle, once the departure of killed
  // entries has shown whether the flush restored or walked back.
  //
  // The ports do not show whether a mispredicted branch holds a checkpoint, so a
  // single mispredict flush whose killed entries leave exactly in F+1 is taken
  // as a restore and any other flush as a walk-back. The walker delay D of a
  // walk-back is derived from the cycle in which its entries leave, and every
  // cycle of D must be one in which the walker serves another thread.
  localparam int unsigned StatusRing = 4;
  localparam int unsigned KillSlots = 8;
  localparam int unsigned MaxWalkSteps = RobEntries / 4;
  localparam int unsigned HistoryDepth = 2048;
  localparam int unsigned WalkerDepth = 4096;

  bit                              status_primed         [StatusRing];
  longint                          status_ring_cycle     [StatusRing];
  thread_status_t [NumThreads-1:0] status_ring           [StatusRing];
  int unsigned                     rob_ring              [StatusRing] [NumThreads];
  int unsigned                     status_held           [NumThreads];
  longint                          status_rob_bias       [NumThreads];
  longint                          status_committed      [NumThreads];
  longint                          status_retired        [NumThreads];
  longint                          status_issued         [NumThreads];
  seq_t                            status_next_seq       [NumThreads];
  seq_t                            status_tail           [NumThreads];
  int unsigned                     status_r2_count       [NumThreads];
  seq_t                            status_r2_end         [NumThreads];
  int unsigned                     status_r2_regs        [NumThreads] [2];
  reg_class_e                      status_dst_class      [NumThreads] [SeqSpace];
  longint                          status_regs_held      [NumThreads] [2];
  longint                          status_regs_committed [NumThreads] [2];

  // Flushes whose killed entries have not left rob_count, oldest first
  int unsigned                     kill_count            [NumThreads];
  longint                          kill_flush            [NumThreads] [KillSlots];
  int unsigned                     kill_entries          [NumThreads] [KillSlots];
  seq_t                            kill_boundary         [NumThreads] [KillSlots];
  bit                              kill_mispredict       [NumThreads] [KillSlots];
  byte                             kill_cp               [NumThreads] [KillSlots];
  int unsigned                     kill_regs             [NumThreads] [KillSlots] [2];
  int unsigned                     kill_step_regs        [NumThreads] [KillSlots] [MaxWalkSteps] [2];
  longint                          kill_other_walks      [NumThreads];
  longint                          status_busy_through   [NumThreads];

  // Register counts seen and predicted without killed destinations
  longint                          history_cycle         [NumThreads] [HistoryDepth];
  longint                          history_observed      [NumThreads] [HistoryDepth] [2];
  longint                          history_expected      [NumThreads] [HistoryDepth] [2];
  longint                          history_lowest        [NumThreads] [HistoryDepth] [2];

  // Cycles in which the walker served a thread
  longint                          walker_cycle          [WalkerDepth];
  int                              walker_owner          [WalkerDepth];
  logic           [NumThreads-1:0] walker_uncertain      [WalkerDepth];
  longint                          restore_flush_cycle   [WalkerDepth];
  longint                          walk_restore_decided  [WalkerDepth];
  int                              walk_restore_thread   [WalkerDepth];

  // Rows held by all threads with every truncation applied, heads from the retire port
  longint                          rows_cycle            [WalkerDepth];
  int unsigned                     rows_held             [WalkerDepth];
  longint                          cover_truncated_row_taken;
  int unsigned                     truncated_rows_max;

  longint                          status_count_differences;
  longint                          status_rob_checks;
  longint                          status_regs_checks;
  longint                          status_regs_rechecked;
  longint                          status_restores;
  longint                          status_walks;
  longint                          status_merged_walks;
  longint                          status_walk_restores;
  longint                          status_walk_delay_max;
  longint                          status_walk_delay_sum;
  longint                          status_moved_exact;
  longint                          status_moved_delay_max;
  longint                          status_paused_walks;
  longint                          cover_dropped_restore_pause;
  longint                          cover_restore_pause;
  longint                          cover_pick_cancelled;
  longint                          cover_pick_cancelled_waiting;

  function automatic void status_timing_reset();
    cp_reset();
    mode_static = 0;
    mode_static_before = 0;
    mode_written_at = -(ModeSettle + 1);
    for (int i = 0; i < StatusRing; i++) begin
      status_primed[i] = 0;
      status_ring_cycle[i] = -1;
    end
    for (int t = 0; t < NumThreads; t++) begin
      status_held[t] = 0;
      status_rob_bias[t] = 0;
      status_committed[t] = 0;
      status_retired[t] = 0;
      status_issued[t] = 0;
      status_next_seq[t] = '0;
      status_tail[t] = '0;
      status_r2_count[t] = 0;
      status_r2_end[t] = '0;
      kill_count[t] = 0;
      kill_other_walks[t] = 0;
      status_busy_through[t] = -1;
      for (int c = 0; c < 2; c++) begin
        status_regs_held[t][c] = 0;
        status_regs_committed[t][c] = 0;
        status_r2_regs[t][c] = 0;
      end
      for (int h = 0; h < HistoryDepth; h++) history_cycle[t][h] = -1;
    end
    for (int w = 0; w < WalkerDepth; w++) begin
      walker_cycle[w] = -1;
      walker_owner[w] = -1;
      walker_uncertain[w] = '0;
      restore_flush_cycle[w] = -1;
      walk_restore_decided[w] = -1;
      walk_restore_thread[w] = -1;
      rows_cycle[w] = -1;
    end
  endfunction

  // Rows of one thread from its oldest micro-op in flight to its next sequence number
  function automatic int unsigned rows_between(seq_t head, seq_t tail);
    logic [SeqW-3:0] first;
    logic [SeqW-3:0] past;
    first = head[SeqW-1:2];
    past = tail[SeqW-1:2] + (tail[1:0] != 2'd0 ? 1'b1 : 1'b0);
    return int'(past - first);
  endfunction

  function automatic void rows_record();
    int unsigned total;
    int unsigned w;
    total = 0;
    for (int t = 0; t < NumThreads; t++) total += rows_between(head_seq[t], status_tail[t]);
    w = int'(cycle % WalkerDepth);
    rows_cycle[w] = cycle;
    rows_held[w] = total;
  endfunction

  // Rows behind a truncated tail are released at the end of the cycle after the
  // last step. Count the truncations whose rows the buffer needed at once: in the
  // cycle after the release every row is held again.
  function automatic void truncation_cover(int unsigned t, longint left_at, int unsigned resolved);
    seq_t old_tail;
    seq_t new_tail;
    int unsigned released;
    old_tail = seq_t'(kill_boundary[t][0] + seq_t'(kill_entries[t][0]));
    new_tail = kill_boundary[t][resolved-1];
    released = rows_between(new_tail, old_tail) - (new_tail[1:0] != 2'd0 ? 1 : 0);
    if (released == 0 || released > RobRows) return;
    if (released > truncated_rows_max) truncated_rows_max = released;
    for (longint at = left_at + 1; at <= left_at + 2 && at < cycle; at++) begin
      int unsigned w;
      w = int'(at % WalkerDepth);
      if (rows_cycle[w] == at && rows_held[w] >= RobRows) begin
        cover_truncated_row_taken++;
        return;
      end
    end
  endfunction

  function automatic int unsigned status_steps(int unsigned entries);
    return (entries + 3) / 4;
  endfunction

  // Report a status count that differs from the prediction
  //
  // These differences fail the test at its end but do not stop it, so that the
  // other checks of the model keep running.
  function automatic void status_count_differs(string message);
    status_count_differences++;
    if (status_count_differences <= longint'(max_printed))
      $display("[%0d] TLM status count differs: %s", cycle, message);
    if (status_count_differences == longint'(max_printed) + 1)
      $display("[%0d] TLM: further status count differences not printed", cycle);
  endfunction


  // Walker state of one cycle
  function automatic void walker_mark(longint at, int unsigned t, bit exact);
    int unsigned w;
    w = int'(at % WalkerDepth);
    if (walker_cycle[w] != at) begin
      walker_cycle[w] = at;
      walker_owner[w] = -1;
      walker_uncertain[w] = '0;
    end
    if (!exact) begin
      walker_uncertain[w][t] = 1'b1;
      return;
    end
    if (walker_owner[w] >= 0 && walker_owner[w] != int'(t)) begin
      status_count_differs($sformatf(
          "cycle %0d: the walker serves t%0d and t%0d at once, from the cycles in which their killed entries left rob_count",
          at, walker_owner[w], t));
    end
    walker_owner[w] = int'(t);
  endfunction

  function automatic bit walker_served_other(longint at, int unsigned t);
    int unsigned w;
    w = int'(at % WalkerDepth);
    if (walker_cycle[w] != at) return 0;
    if (walker_owner[w] >= 0 && walker_owner[w] != int'(t)) return 1;
    for (int u = 0; u < NumThreads; u++) begin
      if (u != t && walker_uncertain[w][u]) return 1;
    end
    return 0;
  endfunction

  // A moved walk-back of another thread may still be in progress
  function automatic bit walker_maybe_other(longint at, int unsigned t);
    if (walker_served_other(at, t)) return 1;

    // A restore decided in this cycle may have cancelled the walk-back the walker picked
    if (restore_flush_cycle[int'((at + 1) % WalkerDepth)] == at + 1) return 1;
    for (int u = 0; u < NumThreads; u++) begin
      if (u != t && kill_count[u] > 1 && kill_flush[u][0] < at) return 1;
    end
    return 0;
  endfunction

  function automatic bit walker_owner_other(longint at, int unsigned t);
    int unsigned w;
    w = int'(at % WalkerDepth);
    return walker_cycle[w] == at && walker_owner[w] >= 0 && walker_owner[w] != int'(t);
  endfunction

  // A restore decided in this cycle ended the walk-back of another thread
  function automatic bit walker_pick_cancel(longint at);
    return walk_restore_decided[int'(at % WalkerDepth)] == at;
  endfunction

  // The walker stepped a third thread, neither t nor the restored one, in this cycle
  function automatic bit walker_left_other(longint at, int unsigned t);
    int unsigned w;
    int restored;
    w = int'(at % WalkerDepth);
    restored = walk_restore_thread[int'((at + 1) % WalkerDepth)];
    return walker_cycle[w] == at && walker_owner[w] >= 0 && walker_owner[w] != int'(t) &&
        walker_owner[w] != restored;
  endfunction

  // Cycles of t's walk-back window in which the walker certainly, or possibly,
  // did not step t: it served another thread, paused t for a restore of t, or
  // lost a pick to a restore
  function automatic void walk_window(int unsigned t, longint first, longint last,
                                      output longint sure, output longint maybe);
    sure = 0;
    maybe = 0;
    for (longint at = first; at <= last; at++) begin
      byte pause;
      pause = walk_pause_at(t, at);
      if (walker_owner_other(at, t) || pause == CpHeld) sure++;
      else if (walker_served_other(at, t) || walker_pick_cancel(at) || pause == CpMaybe) maybe++;
      else begin
        for (int u = 0; u < NumThreads; u++) begin
          if (u != t && kill_count[u] > 1 && kill_flush[u][0] < at) begin
            maybe++;
            break;
          end
        end
      end
    end
  endfunction

  // A walk-back whose delay comes from several causes or was moved by a later flush
  //
  // D is derived from the departure and must lie between the cycles in which the
  // walker certainly did not step t and those in which it possibly did not. When
  // no cycle is uncertain, D is checked exactly and t's steps are known.
  function automatic bit walk_delay_counted(int unsigned t, longint first_flush, longint left_at,
                                            int unsigned resolved, int unsigned entries,
                                            output longint step_cycles[MaxWalkSteps]);
    longint delay;
    longint sure;
    longint maybe;
    int unsigned steps;
    int unsigned step;
    longint last_flush_at;
    steps = status_steps(entries);
    delay = left_at - (first_flush + 1) - longint'(steps);
    last_flush_at = kill_flush[t][resolved-1];
    if (delay < 0 || left_at < last_flush_at + 1) begin
      status_count_differs($sformatf(
          "cycle %0d: t%0d %0d killed entries of the flushes from %0d to %0d left rob_count before the walk-back, earliest %0d",
          left_at, t, entries, first_flush, last_flush_at,
          first_flush + 1 + steps > last_flush_at + 1 ? first_flush + 1 + steps : last_flush_at + 1));
      return 0;
    end
    walk_window(t, first_flush + 1, left_at - 1, sure, maybe);
    if (delay < sure || delay > sure + maybe) begin
      status_count_differs($sformatf(
          "cycle %0d: t%0d walk-back of %0d entries from the flushes in %0d to %0d has walker delay %0d, but the walker served other threads or paused t in %0d cycles for certain and %0d more maybe",
          left_at, t, entries, first_flush, last_flush_at, delay, sure, maybe));
      return 0;
    end

    // Count the causes of the delay and mark the steps of t
    for (longint at = first_flush + 1; at < left_at; at++) begin
      byte pause;
      pause = walk_pause_at(t, at);
      if (pause == CpHeld) begin
        bit dropped;
        dropped = 0;
        for (int k = 0; k < int'(resolved); k++) begin
          if (!kill_mispredict[t][k] && kill_flush[t][k] == at + 3) dropped = 1;
        end
        if (dropped) cover_dropped_restore_pause++;
      end
      if (!walker_owner_other(at, t) && pause == CpNone && !walker_served_other(at, t) &&
          walker_pick_cancel(at) && walker_left_other(at - 1, t)) begin
        cover_pick_cancelled++;
        cover_pick_cancelled_waiting++;
        if (walk_log) $display("WALKLOG pick cancelled at %0d, t %0d paused or moved", at, t);
      end
    end
    step = 0;
    for (longint at = first_flush + 1; at < left_at; at++) begin
      if (maybe != 0) begin
        walker_mark(at, t, 0);
        continue;
      end
      if (walker_owner_other(at, t) || walk_pause_at(t, at) == CpHeld) continue;
      walker_mark(at, t, 1);
      if (step < MaxWalkSteps) step_cycles[step] = at;
      step++;
    end
    if (maybe == 0 && step != steps) begin
      status_count_differs($sformatf(
          "cycle %0d: t%0d walk-back of %0d entries has %0d step cycles, expected %0d", left_at, t,
          entries, step, steps));
      return 0;
    end
    status_walk_delay_sum += delay;
    if (delay > status_walk_delay_max) status_walk_delay_max = delay;
    if (resolved > 1) begin
      status_merged_walks++;
      if (maybe == 0) status_moved_exact++;
      if (delay > status_moved_delay_max) status_moved_delay_max = delay;
    end else begin
      status_walks++;
      status_paused_walks++;
    end
    return maybe == 0;
  endfunction

  // Register counts predicted for a past cycle once the killed entries have left
  function automatic void status_recheck_regs(int unsigned t, longint first, longint last,
                                              longint released_at[MaxWalkSteps],
                                              int unsigned released_regs[MaxWalkSteps][2],
                                              int unsigned releases);
    for (longint at = first; at <= last; at++) begin
      int unsigned h;
      h = int'(at % HistoryDepth);
      if (history_cycle[t][h] != at) begin
        status_count_differs($sformatf(
            "cycle %0d: t%0d register counts of cycle %0d are no longer held for the walk-back check",
            cycle, t, at));
        return;
      end
      for (int c = 0; c < 2; c++) begin
        longint expected;
        expected = history_expected[t][h][c];
        for (int unsigned r = 0; r < releases; r++) begin
          if (released_at[r] <= at) expected -= longint'(released_regs[r][c]);
        end
        history_expected[t][h][c] = expected;
        history_lowest[t][h][c] = expected;
        if (at == cycle - 1) continue;
        status_regs_rechecked++;
        if (history_observed[t][h][c] != expected) begin
          status_count_differs($sformatf(
              "cycle %0d: t%0d %s registers in flight %0d, expected %0d with the killed destinations of the flush in %0d leaving as its entries left",
              at, t, c == 0 ? "integer" : "FP", history_observed[t][h][c], expected,
              kill_flush[t][0]));
          return;
        end
      end
    end
  endfunction

  // Drop the oldest flushes whose killed entries have left
  function automatic void status_drop_kills(int unsigned t, int unsigned resolved);
    for (int k = 0; k < int'(resolved); k++) begin
      for (int c = 0; c < 2; c++) status_regs_held[t][c] -= longint'(kill_regs[t][k][c]);
    end
    for (int k = int'(resolved); k < int'(kill_count[t]); k++) begin
      kill_flush[t][k-resolved] = kill_flush[t][k];
      kill_entries[t][k-resolved] = kill_entries[t][k];
      kill_boundary[t][k-resolved] = kill_boundary[t][k];
      kill_mispredict[t][k-resolved] = kill_mispredict[t][k];
      kill_cp[t][k-resolved] = kill_cp[t][k];
      kill_regs[t][k-resolved] = kill_regs[t][k];
      kill_step_regs[t][k-resolved] = kill_step_regs[t][k];
    end
    kill_count[t] -= resolved;
    kill_other_walks[t] = 0;
  endfunction

  // Check that a mispredict restores exactly when its branch holds a checkpoint by the rule
  function automatic void recovery_check(int unsigned t, bit restored);
    seq_t branch;
    branch = seq_t'(kill_boundary[t][0] - 1'b1);
    if (restored) recovery_restores[t]++;
    else recovery_walks[t]++;
    if (kill_cp[t][0] == CpMaybe) return;
    recovery_checked++;
    if (restored && kill_cp[t][0] == CpNone)
      status_count_differs($sformatf(
          "cycle %0d: t%0d mispredict of seq %0d in %0d restored a checkpoint, but its thread held the limit of %0d or every checkpoint was held when it was renamed",
          kill_flush[t][0] - 1, t, branch, kill_flush[t][0] - 1,
          cp_limit(mode_static)));
    if (!restored && kill_cp[t][0] == CpHeld)
      status_count_differs($sformatf(
          "cycle %0d: t%0d mispredict of seq %0d in %0d walked back, but the branch holds a checkpoint: its thread held fewer than %0d and a checkpoint was free when it was renamed",
          kill_flush[t][0] - 1, t, branch, kill_flush[t][0] - 1,
          cp_limit(mode_static)));
  endfunction

  // The killed entries of the flushes before left_at left rob_count in that cycle
  function automatic void status_killed_left(int unsigned t, longint left_at, int unsigned resolved);
    longint      first_flush;
    int unsigned entries;
    longint      released_at  [MaxWalkSteps];
    int unsigned released_regs[MaxWalkSteps][2];
    int unsigned releases;
    first_flush = kill_flush[t][0];
    entries = 0;
    for (int k = 0; k < int'(resolved); k++) entries += kill_entries[t][k];
    releases = 0;
    if (walk_log)
      $display("WALKLOG t %0d first %0d last %0d left %0d resolved %0d entries %0d mispredict %0d all_first %0d",
               t, first_flush, kill_flush[t][resolved-1], left_at, resolved, entries,
               kill_mispredict[t][resolved-1], !kill_mispredict[t][0]);

    if (resolved == 1 && kill_mispredict[t][0]) recovery_check(t, left_at == first_flush + 1);

    if (resolved == 1 && kill_mispredict[t][0] && left_at == first_flush + 1) begin
      // Restore, every destination leaves in F+2
      status_restores++;
      released_at[0] = first_flush + 2;
      released_regs[0][0] = kill_regs[t][0][0];
      released_regs[0][1] = kill_regs[t][0][1];
      releases = 1;
    end else if (resolved == 1 && walk_paused(t, first_flush + 1, left_at - 1)) begin
      // Walk-back paused by a mispredict of t, D counted over the window
      longint step_cycles[MaxWalkSteps];
      if (walk_delay_counted(t, first_flush, left_at, resolved, entries, step_cycles)) begin
        for (int unsigned step = 0; step < status_steps(entries); step++) begin
          released_at[step] = step_cycles[step] + 2;
          released_regs[step][0] = kill_step_regs[t][0][step][0];
          released_regs[step][1] = kill_step_regs[t][0][step][1];
        end
        releases = status_steps(entries);
      end
    end else if (resolved == 1) begin
      // Walk-back, D derived from the departure
      longint      start;
      longint      delay;
      int unsigned steps;
      steps = status_steps(entries);
      start = left_at - steps;
      delay = start - (first_flush + 1);
      if (delay < 0) begin
        status_count_differs($sformatf(
            "cycle %0d: t%0d %0d killed entries of the flush in %0d left rob_count before the walk-back, earliest %0d",
            left_at, t, entries, first_flush, first_flush + 1 + steps));
      end else begin
        status_walks++;
        status_walk_delay_sum += delay;
        if (delay > status_walk_delay_max) status_walk_delay_max = delay;
        for (longint at = first_flush + 1; at < start; at++) begin
          if (!walker_served_other(at, t) && walker_pick_cancel(at) && walker_left_other(at - 1, t)) begin
            cover_pick_cancelled++;
            cover_pick_cancelled_waiting++;
            if (walk_log) $display("WALKLOG pick cancelled at %0d, t %0d waits", at, t);
          end
          if (!walker_maybe_other(at, t)) begin
            status_count_differs($sformatf(
                "cycle %0d: t%0d waits for the walker after its flush in %0d, but no other thread is walked back in that cycle (walk-back from %0d to %0d)",
                at, t, first_flush, start, left_at - 1));
            break;
          end
        end
        for (int unsigned step = 0; step < steps; step++) begin
          walker_mark(start + step, t, 1);
          released_at[step] = start + step + 2;
          released_regs[step][0] = kill_step_regs[t][0][step][0];
          released_regs[step][1] = kill_step_regs[t][0][step][1];
        end
        releases = steps;
      end
    end else if (kill_mispredict[t][resolved-1] && left_at == kill_flush[t][resolved-1] + 1) begin
      // Restore by a later mispredict, which ends the walk-back
      status_walk_restores++;
      walk_restore_decided[int'((left_at - 2) % WalkerDepth)] = left_at - 2;
      walk_restore_thread[int'((left_at - 2) % WalkerDepth)] = int'(t);
      if (walk_pause_at(t, left_at - 2) == CpHeld) cover_restore_pause++;

      // An idle walker picks t in F+1 of its walk-back flush, which the restore cancels
      if (left_at - 2 == first_flush + 1 && !walker_served_other(left_at - 2, t)) begin
        bit others;
        others = 0;
        for (int u = 0; u < NumThreads; u++) begin
          if (u != t && kill_count[u] != 0 && kill_flush[u][0] < left_at - 2) others = 1;
        end
        if (!others) cover_pick_cancelled++;
      end
      // Leave the restore cycle and the next unmarked, because the walker steps t in neither
      for (longint at = first_flush + 1; at < left_at - 2; at++) walker_mark(at, t, 0);
      released_at[0] = left_at + 1;
      released_regs[0][0] = 0;
      released_regs[0][1] = 0;
      for (int k = 0; k < int'(resolved); k++) begin
        released_regs[0][0] += kill_regs[t][k][0];
        released_regs[0][1] += kill_regs[t][k][1];
      end
      status_recheck_regs(t, left_at + 1, cycle - 1, released_at, released_regs, 1);
    end else begin
      // A walk-back moved by a later flush walks the entries of every flush, D counted over the window
      longint step_cycles[MaxWalkSteps];
      void'(walk_delay_counted(t, first_flush, left_at, resolved, entries, step_cycles));
    end

    if (!(resolved == 1 && kill_mispredict[t][0] && left_at == first_flush + 1) &&
        !(kill_mispredict[t][resolved-1] && left_at == kill_flush[t][resolved-1] + 1))
      truncation_cover(t, left_at, resolved);

    // Recheck the register counts from F+1 and release the destinations
    if (releases != 0)
      status_recheck_regs(t, first_flush + 1, cycle - 1, released_at, released_regs, releases);
    status_drop_kills(t, resolved);
  endfunction

  function automatic longint walk_pause_count(int unsigned t, longint first, longint last);
    longint count;
    count = 0;
    for (longint at = first; at <= last; at++) begin
      if (walk_pause_at(t, at) != CpNone) count++;
    end
    return count;
  endfunction

  function automatic bit walk_paused(int unsigned t, longint first, longint last);
    for (longint at = first; at <= last; at++) begin
      if (walk_pause_at(t, at) != CpNone) return 1;
    end
    return 0;
  endfunction

  // Compare rob_count of two cycles ago
  function automatic void status_check_rob();
    longint checked;
    int unsigned ring;
    bit outstanding[NumThreads];
    bit left[NumThreads];
    int unsigned resolved[NumThreads];
    checked = cycle - 2;
    ring = int'(checked % StatusRing);
    if (!status_primed[ring] || status_ring_cycle[ring] != checked) return;
    for (int t = 0; t < NumThreads; t++) begin
      longint observed;
      longint held;
      int unsigned killed;
      observed = longint'(status_ring[ring][t].rob_count);
      held = longint'(rob_ring[ring][t]) + status_rob_bias[t] - status_committed[t];
      killed = 0;
      resolved[t] = 0;
      for (int k = 0; k < kill_count[t]; k++) begin
        if (kill_flush[t][k] < checked) begin
          killed += kill_entries[t][k];
          resolved[t]++;
        end
      end
      outstanding[t] = killed != 0;
      left[t] = 0;
      status_rob_checks++;
      if (!outstanding[t]) begin
        if (observed != held) begin
          status_count_differs($sformatf("cycle %0d: t%0d rob_count %0d, expected %0d", checked, t,
                                         observed, held));
          status_rob_bias[t] += observed - held;
        end
        continue;
      end
      if (observed == held + killed) continue;
      if (observed != held) begin
        status_count_differs($sformatf(
            "cycle %0d: t%0d rob_count %0d, expected %0d, or %0d once the %0d killed entries of the flush in %0d leave",
            checked, t, observed, held + killed, held, killed, kill_flush[t][0]));
        status_rob_bias[t] += observed - held;
      end
      left[t] = 1;
    end

    // Bound the walker delay while the entries stay
    for (int t = 0; t < NumThreads; t++) begin
      bit others;
      int unsigned entries;
      longint latest;
      if (!outstanding[t]) continue;
      if (left[t]) begin
        status_killed_left(t, checked, resolved[t]);
        continue;
      end
      others = 0;
      for (int u = 0; u < NumThreads; u++) begin
        if (u != t && ((outstanding[u] && !left[u]) || status_busy_through[u] >= checked)) others = 1;
      end
      if (others) kill_other_walks[t]++;
      entries = 0;
      for (int k = 0; k < int'(resolved[t]); k++) entries += kill_entries[t][k];
      latest = kill_flush[t][0] + 1 + status_steps(entries) + kill_other_walks[t] +
          walk_pause_count(t, kill_flush[t][0] + 1, checked);
      if (checked >= latest) begin
        status_count_differs($sformatf(
            "cycle %0d: t%0d %0d killed entries of the flush in %0d still in rob_count, latest %0d (walker delay bound %0d and %0d pauses)",
            checked, t, entries, kill_flush[t][0], latest, kill_other_walks[t],
            walk_pause_count(t, kill_flush[t][0] + 1, checked)));
        status_rob_bias[t] += longint'(entries);
        status_drop_kills(t, resolved[t]);
      end
    end
  endfunction

  // Record int_regs and fp_regs of this cycle and compare those of the last
  //
  // The comparison waits a cycle, because the previous registers of a group
  // committed in C leave in C+1 and the retire port shows the group in C+2.
  // From F+2 until the departure of the killed entries is known, the killed
  // destinations may have left in any number, and status_killed_left checks
  // these cycles again against the exact departure.
  function automatic void status_check_regs();
    for (int t = 0; t < NumThreads; t++) begin
      int unsigned h;
      int unsigned last;
      h = int'(cycle % HistoryDepth);
      history_cycle[t][h] = cycle;
      for (int c = 0; c < 2; c++) begin
        longint expected;
        longint lowest;
        expected = status_regs_held[t][c] - status_regs_committed[t][c];
        lowest = expected;
        for (int k = 0; k < kill_count[t]; k++) begin
          if (cycle >= kill_flush[t][k] + 2) lowest -= longint'(kill_regs[t][k][c]);
        end
        history_observed[t][h][c] = c == 0 ? longint'(status_i[t].int_regs) :
            longint'(status_i[t].fp_regs);
        history_expected[t][h][c] = expected;
        history_lowest[t][h][c] = lowest;
      end

      // Compare the cycle before
      last = int'((cycle - 1) % HistoryDepth);
      if (history_cycle[t][last] != cycle - 1) continue;
      for (int c = 0; c < 2; c++) begin
        longint observed;
        longint expected;
        longint lowest;
        observed = history_observed[t][last][c];
        expected = history_expected[t][last][c];
        lowest = history_lowest[t][last][c];
        status_regs_checks++;
        if (observed >= lowest && observed <= expected) continue;
        status_count_differs($sformatf(
            "cycle %0d: t%0d %s registers in flight %0d, expected %0d to %0d",
            cycle - 1, t, c == 0 ? "integer" : "FP", observed, lowest, expected));
        begin
          longint delta;
          delta = observed - (observed < lowest ? lowest : expected);
          status_regs_held[t][c] += delta;
          history_expected[t][last][c] += delta;
          history_lowest[t][last][c] += delta;
          history_expected[t][h][c] += delta;
          history_lowest[t][h][c] += delta;
        end
      end
    end
  endfunction

  // Record a flush of this cycle
  function automatic void status_take_flush(int unsigned t);
    int unsigned distance;
    int unsigned entries;
    int unsigned k;
    distance = int'(seq_t'(status_tail[t] - flush_i[t].boundary));
    entries = distance <= SeqHalf ? distance : 0;
    if (entries > status_held[t]) entries = status_held[t];
    status_held[t] -= entries;
    if (entries != 0 || flush_i[t].all) status_busy_through[t] = cycle + 2;
    if (distance <= SeqHalf) status_tail[t] = flush_i[t].boundary;
    status_next_seq[t] = flush_i[t].boundary;

    // Group squashed in R2, its registers leave from F+1
    for (int c = 0; c < 2; c++) status_regs_held[t][c] -= longint'(status_r2_regs[t][c]);
    status_r2_count[t] = 0;
    if (entries == 0) return;

    if (kill_count[t] == KillSlots) begin
      fail($sformatf("cycle %0d: t%0d has more than %0d flushes with killed entries outstanding",
                     cycle, t, KillSlots));
      return;
    end
    k = kill_count[t];
    kill_count[t]++;
    kill_flush[t][k] = cycle;
    kill_entries[t][k] = entries;
    kill_boundary[t][k] = flush_i[t].boundary;
    kill_mispredict[t][k] = !flush_i[t].all;
    kill_cp[t][k] = flush_i[t].all ? CpNone : cp_state[t][seq_t'(flush_i[t].boundary - 1'b1)];
    for (int c = 0; c < 2; c++) kill_regs[t][k][c] = 0;
    for (int step = 0; step < MaxWalkSteps; step++) begin
      kill_step_regs[t][k][step][0] = 0;
      kill_step_regs[t][k][step][1] = 0;
    end

    // Steps of four from the youngest
    for (int unsigned n = 0; n < entries; n++) begin
      reg_class_e dst;
      int unsigned step;
      dst = status_dst_class[t][seq_t'(flush_i[t].boundary+seq_t'(n))];
      step = (entries - 1 - n) / 4;
      if (dst == RegInt) begin
        kill_regs[t][k][0]++;
        kill_step_regs[t][k][step][0]++;
      end
      if (dst == RegFp) begin
        kill_regs[t][k][1]++;
        kill_step_regs[t][k][step][1]++;
      end
    end
  endfunction

  // Predict and compare the status counts
  // Compare one event counter of the status port, and follow the engine after a difference
  function automatic longint status_counter_check(int unsigned t, string name,
                                                  logic [31:0] seen, longint expected);
    if (seen == 32'(expected)) return expected;
    fail($sformatf("cycle %0d: t%0d %s %0d, expected %0d", cycle, t, name, seen, 32'(expected)));
    return longint'(seen);
  endfunction

  function automatic void status_timing_step();
    longint retires[NumThreads];
    int unsigned ring;
    int unsigned last;
    for (int t = 0; t < NumThreads; t++) retires[t] = 0;

    // Commits and retired count
    last = int'((cycle - 1) % HistoryDepth);
    for (int i = 0; i < NumRetireSlots; i++) begin
      if (retire_i[i].valid && !retire_i[i].trap && retire_i[i].thread < NumThreads) begin
        int unsigned t;
        int c;
        t = retire_i[i].thread;
        retires[t]++;
        c = retire_i[i].rd_class == RegInt ? 0 : retire_i[i].rd_class == RegFp ? 1 : -1;
        if (c >= 0) begin
          status_regs_committed[t][c]++;
          // The previous register left the count in C+1, the cycle before the retire slot
          if (history_cycle[t][last] == cycle - 1) begin
            history_expected[t][last][c]--;
            history_lowest[t][last][c]--;
          end
        end
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      status_retired[t] = status_counter_check(t, "retired", status_i[t].retired,
                                               status_retired[t]);
      status_retired[t] += retires[t];
      status_committed[t] += retires[t];
    end

    // Issued count, one cycle after the presentation
    for (int t = 0; t < NumThreads; t++) begin
      status_issued[t] = status_counter_check(t, "issued", status_i[t].issued,
                                              status_issued[t]);
    end
    for (int p = 0; p < NumIssuePorts; p++) begin
      if (issue_i[p].valid && issue_i[p].uop.thread < NumThreads)
        status_issued[issue_i[p].uop.thread]++;
    end

    // Reorder buffer count of two cycles ago, then register counts of this cycle
    status_check_rob();
    ring = int'(cycle % StatusRing);
    status_primed[ring] = 1;
    status_ring_cycle[ring] = cycle;
    status_ring[ring] = status_i;
    for (int t = 0; t < NumThreads; t++) rob_ring[ring][t] = status_held[t];
    status_check_regs();

    // Flushes, dispatch at the end of R2 and accepts of this cycle
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_i[t].valid) begin
        if (!flush_i[t].all) restore_flush_cycle[int'(cycle % WalkerDepth)] = cycle;
        cp_flush(t);
        store_flush_cover(t);
        status_take_flush(t);
      end else if (status_r2_count[t] != 0) begin
        status_held[t] += status_r2_count[t];
        status_tail[t] = status_r2_end[t];
      end
      status_r2_count[t] = fe_accept_i[t];
      for (int c = 0; c < 2; c++) status_r2_regs[t][c] = 0;
      for (int i = 0; i < Width; i++) begin
        reg_class_e dst;
        if (i >= fe_accept_i[t]) break;
        dst = renamed_dst(fe_group_i[t][i]);
        status_dst_class[t][seq_t'(status_next_seq[t]+seq_t'(i))] = dst;
        if (dst == RegInt) status_r2_regs[t][0]++;
        if (dst == RegFp) status_r2_regs[t][1]++;
      end

      // Destinations count from R1+1
      for (int c = 0; c < 2; c++) status_regs_held[t][c] += longint'(status_r2_regs[t][c]);
      status_next_seq[t] += seq_t'(fe_accept_i[t]);
      status_r2_end[t] = status_next_seq[t];
    end
    rows_record();
  endfunction

  function automatic void status_timing_report();
    $display(
        "TLM status timing: %0d rob_count checks, %0d register count checks, %0d rechecked after a flush, %0d differences, %0d flushes restored in F+1, %0d walk-backs, %0d moved walk-backs, %0d walk-backs ended by a restore, walker delay mean %0d max %0d cycles",
        status_rob_checks, status_regs_checks, status_regs_rechecked, status_count_differences,
        status_restores, status_walks,
        status_merged_walks, status_walk_restores, status_walks == 0 ? 0 : status_walk_delay_sum / status_walks,
        status_walk_delay_max);
    $display(
        "TLM walker: %0d moved walk-backs with D checked exactly (largest D %0d), %0d walk-backs paused by a mispredict of their thread, checkpoints taken %0d, not taken %0d, undecided %0d",
        status_moved_exact, status_moved_delay_max, status_paused_walks, cp_counts[CpHeld],
        cp_counts[CpNone], cp_counts[CpMaybe]);
    $display(
        "TLM checkpoints: %0d mispredicts checked against the checkpoint rule, restores %0d %0d %0d %0d, walk-backs %0d %0d %0d %0d of threads 0 to 3, branches refused at the static limit of %0d: %0d",
        recovery_checked, recovery_restores[0], recovery_restores[NumThreads > 1 ? 1 : 0],
        recovery_restores[NumThreads > 2 ? 2 : 0], recovery_restores[NumThreads > 3 ? 3 : 0],
        recovery_walks[0], recovery_walks[NumThreads > 1 ? 1 : 0],
        recovery_walks[NumThreads > 2 ? 2 : 0], recovery_walks[NumThreads > 3 ? 3 : 0],
        StaticCheckpoints, cover_static_cp_limit);
    $display(
        "TLM walker cover: walk_moved %0d, walk_restore_pause %0d, walk_dropped_restore_pause %0d, walker_pick_cancelled %0d, walker_pick_cancelled_waiting %0d, truncated_row_taken %0d (most rows behind one truncation %0d)",
        status_moved_exact, cover_restore_pause, cover_dropped_restore_pause, cover_pick_cancelled,
        cover_pick_cancelled_waiting,
        cover_truncated_row_taken, truncated_rows_max);
  endfunction

  // Count cycles in which two threads flush while a third takes a group near the register limit
  function automatic void count_double_flushes();
    int unsigned flushing;
    int unsigned int_total;
    bit other_accepts;
    flushing = 0;
    other_accepts = 0;
    int_total = 0;
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_i[t].valid) flushing++;
      int_total += status_i[t].int_regs;
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (!flush_i[t].valid && fe_accept_i[t] != 0) other_accepts = 1;
    end
    if (flushing >= 2) double_flushes++;
    if (flushing >= 2 && other_accepts && int_total + Width >= IntSpare) double_flush_accepts++;
  endfunction

  // Valid outputs stay low in reset
  function automatic void check_reset_outputs();
    for (int t = 0; t < NumThreads; t++) begin
      if (fe_accept_i[t] != 0 || redirect_i[t].valid || flush_i[t].valid) begin
        fail($sformatf("thread %0d front-end or flush output valid in reset", t));
      end
    end
    for (int p = 0; p < NumIssuePorts; p++)
    if (issue_i[p].valid) fail($sformatf("issue port %0d valid in reset", p));
    for (int i = 0; i < NumRetireSlots; i++) begin
      if (retire_i[i].valid || rf_read_i[i].valid)
        fail($sformatf("retire slot %0d valid in reset", i));
    end
  endfunction

  // Step the model once per cycle
  initial begin
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("tlm_max_printed=%d", max_printed)) max_printed = 20;
    trace = $test$plusargs("tlm_trace");
    walk_log = $test$plusargs("tlm_walk_log");
    cycles_since_reset = 0;
    resets_seen = 0;
    first_cycle_offers = 0;
    for (int t = 0; t < NumThreads; t++) begin
      killed[t] = 0;
      flushes[t] = 0;
      mispredict_flushes[t] = 0;
      full_flushes[t] = 0;
      trap_slots[t] = 0;
    end
    drained_o = '0;
    flush_reuses = 0;
    double_flush_accepts = 0;
    double_flushes = 0;
    for (int t = 0; t < NumThreads; t++) begin
      thread_max_wait[t] = 0;
      flush_ready_kills[t] = 0;
    end
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < 256; r++) begin
        preg_flush_cycle[c][r] = 0;
        preg_flush_thread[c][r] = 0;
      end
    end
    status_rob_checks = 0;
    status_regs_checks = 0;
    status_regs_rechecked = 0;
    status_count_differences = 0;
    status_restores = 0;
    status_walks = 0;
    status_merged_walks = 0;
    status_walk_restores = 0;
    status_walk_delay_max = 0;
    status_walk_delay_sum = 0;
    status_moved_exact = 0;
    status_moved_delay_max = 0;
    status_paused_walks = 0;
    cover_dropped_restore_pause = 0;
    cover_restore_pause = 0;
    cover_pick_cancelled = 0;
    cover_pick_cancelled_waiting = 0;
    cover_truncated_row_taken = 0;
    truncated_rows_max = 0;
    for (int c = 0; c < 3; c++) cp_counts[c] = 0;
    cover_static_cp_limit = 0;
    recovery_checked = 0;
    for (int t = 0; t < NumThreads; t++) begin
      recovery_restores[t] = 0;
      recovery_walks[t] = 0;
    end
    store_flush_gap_min = 1 << 30;
    cover_store_flush_next = 0;
    cover_store_flush_before_retire = 0;
    for (int t = 0; t < NumThreads; t++) last_store_retire[t] = -1;
    dep_uops = 0;
    dep_load_fed = 0;
    dep_loads = 0;
    dep_loads_near = 0;
    for (int t = 0; t < NumThreads; t++) begin
      dep_position[t] = 0;
      for (int c = 0; c < 2; c++) begin
        for (int r = 0; r < NumArchRegs; r++) begin
          dep_load_writer[t][c][r] = -1;
          dep_load_near[t][c][r] = 0;
        end
      end
    end
    replay_settings();
    reset_model();
    status_timing_reset();
  end

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      if (cycles_since_reset != 0) resets_seen++;
      cycles_since_reset = 0;
      check_reset_outputs();
      reset_model();
      status_timing_reset();
      drained_o = '0;
    end else begin
      cycles_since_reset++;
      take_apb();
      for (int t = 0; t < NumThreads; t++) begin
        if (!div_idle_i[t]) last_div_busy[t] = cycle;
        if (irq_i[t]) irq_seen[t] = 1;
      end
      take_completions();
      take_load_status();
      take_retire();
      count_double_flushes();
      take_flushes();
      replay_apply();
      take_issues();
      take_accepts();
      take_releases();
      check_status();
      replay_check_counts();
      status_timing_step();
      replay_end_cycle();
      rf_read_prev = rf_read_i;
      rf_data_prev = rf_read_data_i;
      for (int t = 0; t < NumThreads; t++) begin
        mispredict_due[t] = mispredict_now[t];
        mispredict_now[t].valid = 0;
      end
    end
  end

  // Fail the cover points named by +tlm_cover that were never reached
  function automatic void require_cover(string list, string name, longint count);
    if (list.len() == 0) return;
    for (int position = 0; position + name.len() <= list.len(); position++) begin
      if (list.substr(position, position + name.len() - 1) != name) continue;
      if (position != 0 && list[position-1] != ",") continue;
      if (position + name.len() != list.len() && list[position+name.len()] != ",") continue;
      $display("TLM cover %s: %0d", name, count);
      if (count == 0) fail($sformatf("cover point %s never reached", name));
      return;
    end
  endfunction

  function automatic void require_covers();
    string list;
    string name;
    if (!$value$plusargs("tlm_cover=%s", list)) return;

    // Reject a name that is not a cover point of the model
    name = "";
    for (int position = 0; position <= list.len(); position++) begin
      if (position == list.len() || list[position] == ",") begin
        if (!(name inside {"walk_moved", "walk_restore_pause", "walk_dropped_restore_pause",
                           "walker_pick_cancelled", "walker_pick_cancelled_waiting", "store_flush_next",
                           "store_flush_before_retire", "truncated_row_taken",
                           "static_checkpoint_limit"}))
          fail($sformatf("unknown cover point %s", name));
        name = "";
      end else begin
        name = {name, list.substr(position, position)};
      end
    end
    require_cover(list, "walk_moved", status_moved_exact);
    require_cover(list, "walk_restore_pause", cover_restore_pause);
    require_cover(list, "walk_dropped_restore_pause", cover_dropped_restore_pause);
    require_cover(list, "walker_pick_cancelled", cover_pick_cancelled);
    require_cover(list, "walker_pick_cancelled_waiting", cover_pick_cancelled_waiting);
    require_cover(list, "store_flush_next", cover_store_flush_next);
    require_cover(list, "truncated_row_taken", cover_truncated_row_taken);
    require_cover(list, "store_flush_before_retire", cover_store_flush_before_retire);
    require_cover(list, "static_checkpoint_limit", cover_static_cp_limit);
  endfunction

  // Print the load dependence of the retired stream and check its floor
  function automatic void load_dependence_report();
    int near_min_pct;
    real fed_pct;
    real near_pct;
    fed_pct = dep_uops == 0 ? 0.0 : 100.0 * real'(dep_load_fed) / real'(dep_uops);
    near_pct = dep_loads == 0 ? 0.0 : 100.0 * real'(dep_loads_near) / real'(dep_loads);
    $display("TLM load dependence: %0d of %0d retired micro-ops read a load result (%0.1f%%), %0d of %0d loads are read within the next four micro-ops (%0.1f%%)",
             dep_load_fed, dep_uops, fed_pct, dep_loads_near, dep_loads, near_pct);
    if ($value$plusargs("load_near_min_pct=%d", near_min_pct) && near_pct < real'(near_min_pct))
      fail($sformatf("%0.1f%% of the loads are read within four micro-ops, the mix needs %0d%%",
                     near_pct, near_min_pct));
  endfunction

  // Summary for the end-of-test line
  function automatic void report();
    for (int t = 0; t < NumThreads; t++) begin
      if (accepted[t] == 0 && retired[t] == 0) continue;
      $display(
          "TLM thread %0d: accepted %0d retired %0d (traps %0d) killed %0d issued %0d replayed %0d in flight %0d",
          t, accepted[t], retired[t], trap_slots[t], killed[t], issued[t], replayed[t],
          live_count[t]);
      $display("TLM thread %0d: flushes %0d (mispredict %0d, full %0d)", t, flushes[t],
               mispredict_flushes[t], full_flushes[t]);
      if (live_count[t] != 0) begin
        entry_t head;
        head = entries[t][head_seq[t]];
        $display(
            "TLM thread %0d: oldest %s class %0d, issued %0d times (last in %0d), completed %0d (in %0d on port %0d)",
            t, uop_name(t, head_seq[t]), head.uop.uop_class, head.issues, head.last_issue,
            head.completed, head.cpl_cycle, head.cpl_port);
        if (head.status_seen)
          $display("TLM thread %0d: oldest load status %0d", t, head.last_status);
      end
    end
    $display("TLM progress: %0d oldest-ready issues measured, longest wait %0d cycles (bound %0d)",
             progress_samples, max_wait, ProgressBound);
    for (int t = 0; t < NumThreads; t++) begin
      if (accepted[t] == 0) continue;
      $display("TLM progress thread %0d: longest wait %0d cycles", t, thread_max_wait[t]);
    end
    $display(
        "TLM flush cover: ready load, multiply or FP micro-ops killed before issue %0d %0d %0d %0d, flushed registers reused by another thread within 16 cycles %0d, cycles with two flushes %0d, of them with a third thread taking a group within %0d integer registers of the pool %0d",
        flush_ready_kills[0], flush_ready_kills[NumThreads > 1 ? 1 : 0],
        flush_ready_kills[NumThreads > 2 ? 2 : 0], flush_ready_kills[NumThreads > 3 ? 3 : 0],
        flush_reuses, double_flushes, Width, double_flush_accepts);
    $display("TLM occupancy: peak rob %0d, peak int registers in flight %0d of %0d, fp %0d of %0d",
             max_rob_total, max_int_inflight, IntSpare, max_fp_inflight, FpSpare);
    $display(
        "TLM checks: %0d quiet-status checks, %0d drain checks, %0d mid-traffic resets, %0d groups offered in the first cycle after reset",
        stable_checks, drain_checks, resets_seen, first_cycle_offers);
    $display("TLM full flushes: %0d at the oldest micro-op, %0d behind commits not yet retired",
             boundary_head_flushes, boundary_next_flushes);
    replay_report();
    load_dependence_report();
    status_timing_report();
    $display("TLM store cover: %0d full flushes three cycles after a store commit of their thread, %0d before its retire slot, shortest gap %0d cycles",
             cover_store_flush_next, cover_store_flush_before_retire,
             store_flush_gap_min == (1 << 30) ? -1 : store_flush_gap_min);
    require_covers();
    $display("TLM errors: %0d", errors);
  endfunction

endmodule
