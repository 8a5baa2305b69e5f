// Issue queue

`include "ysmt_assert.svh"

module ysmt_issue_queue
  import ysmt_pkg::*;
#(
    parameter queue_e Queue = QueueIq0,
    parameter int unsigned Entries = Iq0Entries,
    localparam int unsigned NumPorts = (Queue == QueueFq) ? 1 : 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input dispatch_t  dispatch_i,
    input rob_alloc_t rob_alloc_i,

    // Wakeup, flush and select masks
    input wakeup_t [NumWakeupBuses-1:0] wakeup_i,
    input flush_t  [    NumThreads-1:0] flush_i,
    input logic    [    NumThreads-1:0] div_idle_i,
    input poison_t [    NumThreads-1:0] poison_mask_i,

    // Load status applied in S+5
    /* verilator lint_off UNUSEDSIGNAL */
    // Loads are found by thread and sequence number, so the ROB index is not used
    input replay_apply_t replay_apply_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Selected micro-ops and their fixed-latency wakeups
    output issue_t  [NumPorts-1:0] select_o,
    output wakeup_t [NumPorts-1:0] wake_o,

    // Occupancy
    output logic [   NumPorts-1:0][QueueCountW-1:0] port_load_o,
    output logic [ NumThreads-1:0][QueueCountW-1:0] thread_count_o,
    output logic [QueueCountW-1:0]                  free_o
);

  localparam port_e FirstPort = queue_first_port(Queue);
  localparam port_e SecondPort = port_e'(3'(FirstPort) + 3'd1);
  localparam bit HasPc = (Queue == QueueIq0);
  localparam bit HasSqIdx = (Queue == QueueMq);
  localparam bit HasDivide = (Queue == QueueIq1);
  localparam bit HasLoad = (Queue == QueueMq);
  localparam int unsigned SlotW = $clog2(Width);

  typedef struct packed {
    thread_t    thread;
    seq_t       seq;
    rob_idx_t   rob_idx;
    uop_class_e uop_class;
    insn_t      insn;
    reg_class_e src1_class;
    preg_t      src1;
    reg_class_e src2_class;
    preg_t      src2;
    reg_class_e dst_class;
    preg_t      dst;
  } entry_t;

  // Entry state
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] issued_q;
  logic [Entries-1:0] issued_d;
  logic [Entries-1:0] second_q;
  logic [Entries-1:0] second_d;
  logic [Entries-1:0] divide_q;
  logic [Entries-1:0] divide_d;
  logic [Entries-1:0] fixed_q;
  logic [Entries-1:0] fixed_d;
  logic [Entries-1:0] load_q;
  logic [Entries-1:0] load_d;
  logic [Entries-1:0] ready1_q;
  logic [Entries-1:0] ready1_d;
  logic [Entries-1:0] ready2_q;
  logic [Entries-1:0] ready2_d;
  poison_t [Entries-1:0] poison1_q;
  poison_t [Entries-1:0] poison1_d;
  poison_t [Entries-1:0] poison2_q;
  poison_t [Entries-1:0] poison2_d;
  thread_mask_t [Entries-1:0] thread_q;
  thread_mask_t [Entries-1:0] thread_d;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] older_d;
  entry_t [Entries-1:0] entry_q;
  issue_uop_t [Entries-1:0] entry_uop;
  poison_t [Entries-1:0] entry_poison;
  poison_t [Entries-1:0] entry_mask;
  xlen_t [Entries-1:0] pc_q;
  xlen_t [Entries-1:0] pred_npc_q;
  sq_idx_t [Entries-1:0] sq_idx_q;

  // Dispatch slots
  logic [Width-1:0] slot_here;
  logic [Width-1:0] slot_second;
  entry_t [Width-1:0] slot_entry;
  logic [Width-1:0][Entries-1:0] slot_target;
  logic [Width-1:0][Entries-1:0] slot_before;
  logic [Width-1:0][Entries-1:0] free_pick;
  count_t write_count;
  count_t [NumPorts-1:0] port_write_count;

  // Entry writes
  logic [Entries-1:0] write;
  logic [Entries-1:0][Entries-1:0] write_before;
  entry_t [Entries-1:0] write_entry;
  logic [Entries-1:0] write_ready1;
  logic [Entries-1:0] write_ready2;
  poison_t [Entries-1:0] write_poison1;
  poison_t [Entries-1:0] write_poison2;
  logic [Entries-1:0] write_second;

  // Select and release
  thread_mask_t divide_ok;
  thread_mask_t divide_issued_q;
  thread_mask_t divide_issued_d;
  logic [Entries-1:0] eligible;
  logic [NumPorts-1:0][Entries-1:0] request;
  logic [NumPorts-1:0][Entries-1:0] grant;
  logic [Entries-1:0] granted;
  logic [Entries-1:0] kill;
  logic [Entries-1:0] release_entry;
  poison_t clear_bit;
  poison_t cancel_bit;
  logic [Entries-1:0] cancel1;
  logic [Entries-1:0] cancel2;
  logic [Entries-1:0] entry_cancel;
  logic [Entries-1:0] apply_match;
  logic [Entries-1:0] load_done;
  logic [Entries-1:0] load_retry;
  logic [Entries-1:0] keep;
  logic [QueueCountW-1:0] free_q;
  logic [QueueCountW-1:0] free_d;
  logic [NumPorts-1:0][QueueCountW-1:0] port_load_q;
  logic [NumPorts-1:0][QueueCountW-1:0] port_load_d;
  logic [NumThreads-1:0][QueueCountW-1:0] thread_count_q;
  logic [NumThreads-1:0][QueueCountW-1:0] thread_count_d;

  // Decode dispatch slots bound to this queue
  // Rename never dispatches a thread that is flushed in the same cycle. The gate
  // below only keeps a contract violation from corrupting the queue.
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      slot_here[slot] = dispatch_i.valid && !flush_i[dispatch_i.thread].valid
                     && dispatch_i.slot[slot].valid && dispatch_i.slot[slot].port != PortNone
                     && port_queue(dispatch_i.slot[slot].port) == Queue;
      slot_second[slot] = NumPorts > 1 && dispatch_i.slot[slot].port == SecondPort;
      slot_entry[slot] = '{
          thread: dispatch_i.thread,
          seq: rob_alloc_i.seq[slot],
          rob_idx: rob_alloc_i.rob_idx[slot],
          uop_class: dispatch_i.slot[slot].uop_class,
          insn: dispatch_i.slot[slot].insn,
          src1_class: dispatch_i.slot[slot].src1_class,
          src1: dispatch_i.slot[slot].src1,
          src2_class: dispatch_i.slot[slot].src2_class,
          src2: dispatch_i.slot[slot].src2,
          dst_class: dispatch_i.slot[slot].dst_class,
          dst: dispatch_i.slot[slot].dst
      };
    end
  end

  // Pick the lowest free entries
  always_comb begin
    logic [Entries-1:0] free_left;
    free_left = ~valid_q;
    for (int pick = 0; pick < Width; pick++) begin
      free_pick[pick] = free_left & (~free_left + Entries'(1));
      free_left = free_left & ~free_pick[pick];
    end
  end

  // Assign free entries to slots in order
  always_comb begin
    logic [  SlotW-1:0] rank;
    logic [Entries-1:0] taken;
    rank = '0;
    taken = '0;
    write_count = '0;
    port_write_count = '0;
    for (int slot = 0; slot < Width; slot++) begin
      slot_target[slot] = slot_here[slot] ? free_pick[rank] : '0;
      slot_before[slot] = taken;
      taken |= slot_target[slot];
      rank = rank + SlotW'(slot_here[slot]);
      write_count = write_count + count_t'(slot_here[slot]);
      if (slot_here[slot]) begin
        port_write_count[slot_second[slot]] = port_write_count[slot_second[slot]] + count_t'(1);
      end
    end
  end

  // Steer slot data to the written entries
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      write[entry] = 1'b0;
      write_before[entry] = '0;
      write_entry[entry] = '0;
      write_ready1[entry] = 1'b0;
      write_ready2[entry] = 1'b0;
      write_poison1[entry] = '0;
      write_poison2[entry] = '0;
      write_second[entry] = 1'b0;
      for (int slot = 0; slot < Width; slot++) begin
        if (slot_target[slot][entry]) begin
          write[entry] = 1'b1;
          write_before[entry] = slot_before[slot];
          write_entry[entry] = slot_entry[slot];
          write_ready1[entry] = dispatch_i.slot[slot].src1_ready
                             || dispatch_i.slot[slot].src1_class == RegNone;
          write_ready2[entry] = dispatch_i.slot[slot].src2_ready
                             || dispatch_i.slot[slot].src2_class == RegNone;
          write_poison1[entry] = dispatch_i.slot[slot].src1_poison;
          write_poison2[entry] = dispatch_i.slot[slot].src2_poison;
          write_second[entry] = slot_second[slot];
        end
      end
    end
  end

  // Split the applied status into a clear and a cancel
  // A hit clears its bit, a miss or conflict also sends every source with it back to busy.
  assign clear_bit  = replay_apply_i.valid ? replay_apply_i.poison : '0;
  assign cancel_bit = replay_apply_i.status != LoadHit ? clear_bit : '0;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      cancel1[entry] = |(poison1_q[entry] & cancel_bit);
      cancel2[entry] = |(poison2_q[entry] & cancel_bit);
      entry_cancel[entry] = valid_q[entry] && (cancel1[entry] || cancel2[entry]);
    end
  end

  // Wake sources on tag matches
  // Rename already folds this cycle's buses and status into the dispatched sources. No
  // bus carries a cancelled bit, so the cancel only needs the registered poison.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      logic hit1;
      logic hit2;
      poison_t bus_poison1;
      poison_t bus_poison2;
      hit1 = 1'b0;
      hit2 = 1'b0;
      bus_poison1 = '0;
      bus_poison2 = '0;
      for (int bus = 0; bus < NumWakeupBuses; bus++) begin
        if (wakeup_i[bus].valid && wakeup_i[bus].rclass == entry_q[entry].src1_class
            && wakeup_i[bus].tag == entry_q[entry].src1) begin
          hit1 = 1'b1;
          bus_poison1 |= wakeup_i[bus].poison;
        end
        if (wakeup_i[bus].valid && wakeup_i[bus].rclass == entry_q[entry].src2_class
            && wakeup_i[bus].tag == entry_q[entry].src2) begin
          hit2 = 1'b1;
          bus_poison2 |= wakeup_i[bus].poison;
        end
      end
      if (write[entry]) begin
        ready1_d[entry]  = write_ready1[entry] && !(|(write_poison1[entry] & cancel_bit));
        ready2_d[entry]  = write_ready2[entry] && !(|(write_poison2[entry] & cancel_bit));
        poison1_d[entry] = ready1_d[entry] ? write_poison1[entry] & ~clear_bit : '0;
        poison2_d[entry] = ready2_d[entry] ? write_poison2[entry] & ~clear_bit : '0;
      end else begin
        ready1_d[entry]  = (ready1_q[entry] && !cancel1[entry]) || hit1;
        ready2_d[entry]  = (ready2_q[entry] && !cancel2[entry]) || hit2;
        poison1_d[entry] = (ready1_q[entry] && !cancel1[entry] ? poison1_q[entry] : bus_poison1)
                         & ~clear_bit;
        poison2_d[entry] = (ready2_q[entry] && !cancel2[entry] ? poison2_q[entry] : bus_poison2)
                         & ~clear_bit;
      end
    end
  end

  // Gate divides on the per-thread divider
  always_comb begin
    divide_ok = div_idle_i & ~divide_issued_q;
  end

  // Pick each entry's poison mask by thread
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_mask[entry] = '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        entry_mask[entry] |= {PoisonW{thread_q[entry][thread]}} & poison_mask_i[thread];
      end
    end
  end

  // Form requests per port
  // This path starts the wakeup and select loop, so only masks that are ready early
  // in the cycle are ANDed in.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      eligible[entry] = valid_q[entry] && !issued_q[entry] && ready1_q[entry] && ready2_q[entry]
                     && !(|(entry_poison[entry] & entry_mask[entry]))
                     && (!divide_q[entry] || |(thread_q[entry] & divide_ok));
    end
    request[0] = eligible & ~second_q;
    if (NumPorts > 1) begin
      request[NumPorts-1] = eligible & second_q;
    end
  end

  // Select per port
  for (genvar port = 0; port < NumPorts; port++) begin : gen_select
    ysmt_select #(
        .Entries(Entries)
    ) u_select (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(request[port]),
        .older_i  (older_q),
        .thread_i (thread_q),
        .grant_o  (grant[port])
    );
  end

  // Find entries killed by flushes
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      kill[entry] = valid_q[entry] &&
          seq_killed(flush_i[entry_q[entry].thread], entry_q[entry].seq);
    end
  end

  // Present entries as issue micro-ops
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_uop[entry] = '{
          thread: entry_q[entry].thread,
          seq: entry_q[entry].seq,
          rob_idx: entry_q[entry].rob_idx,
          uop_class: entry_q[entry].uop_class,
          insn: entry_q[entry].insn,
          pc: pc_q[entry],
          pred_npc: pred_npc_q[entry],
          src1_class: entry_q[entry].src1_class,
          src1: entry_q[entry].src1,
          src2_class: entry_q[entry].src2_class,
          src2: entry_q[entry].src2,
          dst_class: entry_q[entry].dst_class,
          dst: entry_q[entry].dst,
          sq_idx: sq_idx_q[entry]
      };
      entry_poison[entry] = poison1_q[entry] | poison2_q[entry];
    end
  end

  // Read out the granted entries
  // Grants are one-hot, so an AND-OR tree replaces a priority mux on the loop. Killed
  // winners still hold the port for the cycle but issue nothing and wake nothing.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic [$bits(issue_uop_t)-1:0] uop;
      poison_t poison;
      logic issue_valid;
      logic wake_valid;
      uop = '0;
      poison = '0;
      issue_valid = 1'b0;
      wake_valid = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        uop |= {$bits(issue_uop_t) {grant[port][entry]}} & entry_uop[entry];
        poison |= {PoisonW{grant[port][entry]}} & entry_poison[entry];
        issue_valid |= grant[port][entry] && !kill[entry];
        wake_valid |= grant[port][entry] && fixed_q[entry] && !kill[entry];
      end
      select_o[port].valid = issue_valid;
      select_o[port].uop = uop;
      wake_o[port].valid = wake_valid;
      wake_o[port].rclass = select_o[port].uop.dst_class;
      wake_o[port].tag = select_o[port].uop.dst;
      wake_o[port].thread = select_o[port].uop.thread;
      wake_o[port].seq = select_o[port].uop.seq;
      wake_o[port].poison = poison & ~clear_bit;
    end
  end

  // Track divides issued last cycle
  always_comb begin
    divide_issued_d = '0;
    if (HasDivide && select_o[NumPorts-1].valid
        && select_o[NumPorts-1].uop.uop_class == UopDiv) begin
      divide_issued_d[select_o[NumPorts-1].uop.thread] = 1'b1;
    end
  end

  // Match the applied status against the loads held in MQ
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      apply_match[entry] = HasLoad && replay_apply_i.valid && valid_q[entry] && issued_q[entry]
                        && load_q[entry] && thread_q[entry][replay_apply_i.thread]
                        && entry_q[entry].seq == replay_apply_i.seq;
      load_done[entry] = apply_match[entry] && replay_apply_i.status != LoadConflict;
      load_retry[entry] = apply_match[entry] && replay_apply_i.status == LoadConflict;
    end
  end

  // Release issued entries
  // Other micro-ops leave at the end of S+1 unless their bit is cancelled then, which
  // returns them to waiting. A load stays until its status is applied in S+5.
  always_comb begin
    granted = '0;
    for (int port = 0; port < NumPorts; port++) begin
      granted |= grant[port];
    end
    release_entry = issued_q & ~entry_cancel & (~load_q | load_done);
    keep = valid_q & ~release_entry & ~kill;
    valid_d = keep | write;
    issued_d = keep & (issued_q | granted) & ~entry_cancel & ~load_retry;
  end

  // Update static entry fields
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      second_d[entry] = write[entry] ? write_second[entry] : second_q[entry];
      divide_d[entry] = write[entry] ? write_entry[entry].uop_class == UopDiv : divide_q[entry];
      fixed_d[entry] = write[entry] ? write_entry[entry].dst_class != RegNone
                                      && write_entry[entry].uop_class != UopDiv
                                    : fixed_q[entry];
      load_d[entry] = write[entry] ? HasLoad && write_entry[entry].uop_class == UopLoad
                                   : load_q[entry];
      thread_d[entry] = thread_q[entry];
      if (write[entry]) begin
        thread_d[entry] = '0;
        thread_d[entry][dispatch_i.thread] = 1'b1;
      end
    end
  end

  // Order new entries behind their thread
  always_comb begin
    logic [Entries-1:0] same_thread;
    for (int entry = 0; entry < Entries; entry++) begin
      same_thread[entry] = valid_q[entry] && thread_q[entry][dispatch_i.thread];
    end
    for (int entry = 0; entry < Entries; entry++) begin
      older_d[entry] = write[entry] ? same_thread | write_before[entry] : older_q[entry] & ~write;
    end
  end

  // Count occupancy for the next cycle
  always_comb begin
    free_d = QueueCountW'(Entries) - QueueCountW'($countones(keep)) - QueueCountW'(write_count);
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic [Entries-1:0] owned;
      for (int entry = 0; entry < Entries; entry++) begin
        owned[entry] = keep[entry] && thread_q[entry][thread];
      end
      thread_count_d[thread] = QueueCountW'($countones(owned));
      if (dispatch_i.thread == thread_t'(thread)) begin
        thread_count_d[thread] = thread_count_d[thread] + QueueCountW'(write_count);
      end
    end
    port_load_d[0] = QueueCountW'($countones(keep & ~issued_d & ~second_q)) +
        QueueCountW'(port_write_count[0]);
    if (NumPorts > 1) begin
      port_load_d[NumPorts-1] = QueueCountW'($countones(keep & ~issued_d & second_q)) +
          QueueCountW'(port_write_count[NumPorts-1]);
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      issued_q <= '0;
      second_q <= '0;
      divide_q <= '0;
      fixed_q <= '0;
      load_q <= '0;
      ready1_q <= '0;
      ready2_q <= '0;
      poison1_q <= '0;
      poison2_q <= '0;
      thread_q <= '0;
      older_q <= '0;
      divide_issued_q <= '0;
      free_q <= QueueCountW'(Entries);
      port_load_q <= '0;
      thread_count_q <= '0;
    end else begin
      valid_q <= valid_d;
      issued_q <= issued_d;
      second_q <= second_d;
      divide_q <= divide_d;
      fixed_q <= fixed_d;
      load_q <= load_d;
      ready1_q <= ready1_d;
      ready2_q <= ready2_d;
      poison1_q <= poison1_d;
      poison2_q <= poison2_d;
      thread_q <= thread_d;
      older_q <= older_d;
      divide_issued_q <= divide_issued_d;
      free_q <= free_d;
      port_load_q <= port_load_d;
      thread_count_q <= thread_count_d;
    end
  end

  // Entry payload
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (write[entry]) begin
        entry_q[entry] <= write_entry[entry];
      end
    end
  end

  // Branch payload
  if (HasPc) begin : gen_pc
    always_ff @(posedge clk_i) begin
      for (int slot = 0; slot < Width; slot++) begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (slot_target[slot][entry]) begin
            pc_q[entry] <= dispatch_i.slot[slot].pc;
            pred_npc_q[entry] <= dispatch_i.slot[slot].pred_npc;
          end
        end
      end
    end
  end else begin : gen_no_pc
    assign pc_q = '0;
    assign pred_npc_q = '0;
  end

  // Store-queue index
  if (HasSqIdx) begin : gen_sq_idx
    always_ff @(posedge clk_i) begin
      for (int slot = 0; slot < Width; slot++) begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (slot_target[slot][entry]) begin
            sq_idx_q[entry] <= dispatch_i.slot[slot].sq_idx;
          end
        end
      end
    end
  end else begin : gen_no_sq_idx
    assign sq_idx_q = '0;
  end

  assign free_o = free_q;
  assign port_load_o = port_load_q;
  assign thread_count_o = thread_count_q;

  // Issue history for the assertions
`ifndef SYNTHESIS
  logic [Entries-1:0] granted_once_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_once_q <= '0;
    end else begin
      granted_once_q <= (granted_once_q | granted) & ~write & ~entry_cancel & ~load_retry;
    end
  end

  `YSMT_ASSERT(IssueOnceUntilCancel, (granted & granted_once_q) == '0)
`endif

  // A bit taken by the load bus has no carrier left in the queue
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry_checks
    `YSMT_ASSERT(PoisonBitFree,
                 wakeup_i[BusLoad].valid && valid_q[entry] |->
                 ((poison1_q[entry] | poison2_q[entry]) & wakeup_i[BusLoad].poison) == '0)
  end

  if (HasLoad) begin : gen_load_checks
    `YSMT_ASSERT(StatusHasHeldLoad, replay_apply_i.valid |-> $onehot(apply_match))
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    `YSMT_ASSERT(GrantWasReady, (grant[port] & ~request[port]) == '0)
    `YSMT_ASSERT(GrantWasEligible,
                 (grant[port] & ~(valid_q & ~issued_q & ready1_q & ready2_q)) == '0)
    `YSMT_ASSERT(NoKilledIssue,
                 select_o[port].valid |-> !seq_killed(
                     flush_i[select_o[port].uop.thread], select_o[port].uop.seq
                 ))
    `YSMT_ASSERT(NoKilledWake,
                 wake_o[port].valid |-> !seq_killed(flush_i[wake_o[port].thread], wake_o[port].seq))
    `YSMT_ASSERT_KNOWN(SelectValidKnown, select_o[port].valid)
    `YSMT_ASSERT_KNOWN(WakeValidKnown, wake_o[port].valid)
  end

  if (NumPorts > 1) begin : gen_port_pair_checks
    `YSMT_ASSERT(PortsGrantDistinct, (grant[0] & grant[1]) == '0)
  end

  `YSMT_ASSERT(NoWriteToValid, (write & valid_q) == '0)
  `YSMT_ASSERT(CreditsNotNegative, int'(write_count) <= int'(free_q))
  `YSMT_ASSERT(NoLostWrite, $countones(write) == int'(write_count))
  `YSMT_ASSERT(FreeCountMatches, int'(free_q) == Entries - $countones(valid_q))
  `YSMT_ASSERT(DispatchNotFlushed, dispatch_i.valid |-> !flush_i[dispatch_i.thread].valid)

endmodule
