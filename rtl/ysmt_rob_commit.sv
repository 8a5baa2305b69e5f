// Commit selection

`include "ysmt_assert.svh"

module ysmt_rob_commit
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Round-robin choice for the static mode
    input logic static_mode_i,

    // Thread queues
    input seq_t    [NumThreads-1:0] head_i,
    input seq_t    [NumThreads-1:0] tail_i,
    input sq_idx_t [NumThreads-1:0] sq_next_i,

    // Head windows
    input logic [NumThreads-1:0][Width-1:0] win_complete_i,
    input logic [NumThreads-1:0][Width-1:0] win_exception_i,
    input logic [NumThreads-1:0][Width-1:0] win_refetch_i,
    input logic [NumThreads-1:0][Width-1:0] win_mispredict_i,
    input logic [NumThreads-1:0][Width-1:0] win_serialize_i,
    input logic [NumThreads-1:0][Width-1:0] win_wfi_i,
    input logic [NumThreads-1:0][Width-1:0] win_missed_i,

    // Recovery state
    input logic  [NumThreads-1:0] limit_valid_i,
    input seq_t  [NumThreads-1:0] limit_seq_i,
    input logic  [NumThreads-1:0] irq_pending_i,
    input logic  [NumThreads-1:0] kill_pending_i,
    input xlen_t [NumThreads-1:0] log_target_i,

    // Read port of the chosen thread and head advance
    output thread_t                commit_thread_o,
    output logic                   commit_valid_o,
    output count_t                 commit_count_o,
    input  rob_idx_t   [Width-1:0] commit_rob_idx_i,
    input  reg_class_e [Width-1:0] commit_dst_class_i,
    input  areg_t      [Width-1:0] commit_dst_arch_i,
    input  preg_t      [Width-1:0] commit_dst_i,
    input  preg_t      [Width-1:0] commit_dst_old_i,
    input  logic       [Width-1:0] commit_store_i,
    input  cause_t                 commit_cause_i,
    input  sq_idx_t                commit_sq_idx_i,

    // Events seen at the chosen head
    output logic log_pop_o,
    output logic park_o,
    output logic event_o,
    output logic event_kill_o,

    // Commit record, valid in the commit cycle
    output logic                   rec_valid_o,
    output thread_t                rec_thread_o,
    output logic       [Width-1:0] rec_slot_valid_o,
    output rob_idx_t   [Width-1:0] rec_rob_idx_o,
    output reg_class_e [Width-1:0] rec_dst_class_o,
    output areg_t      [Width-1:0] rec_dst_arch_o,
    output preg_t      [Width-1:0] rec_dst_o,
    output logic       [Width-1:0] rec_store_o,
    output logic       [Width-1:0] rec_mispredict_o,
    output xlen_t                  rec_target_o,
    output logic                   rec_trap_o,
    output logic                   rec_intr_o,
    output logic                   rec_refetch_o,
    output logic                   rec_kill_o,
    output logic                   rec_head_valid_o,
    output cause_t                 rec_cause_o,
    output seq_t                   rec_seq_o,
    output sq_idx_t                rec_sq_idx_o,

    // Old registers of the committed group
    output preg_release_t [Width-1:0] commit_release_o,

    // Miss throttle of every thread
    output logic [NumThreads-1:0] miss_throttled_o
);

  localparam int unsigned PassW = $clog2(CommitPassLimit + NumThreads + 1);
  localparam cause_t IrqCause = cause_t'(11);
  localparam int unsigned MissHold = 16;
  localparam int unsigned MissHoldW = $clog2(MissHold + 1);

  typedef logic [WidthCountW-1:0] weight_t;

  // Thread a number of steps after base, wrapping at NumThreads
  function automatic thread_t thread_after(thread_t base, int unsigned step);
    int unsigned thread;
    thread = int'(base) + step;
    if (thread >= NumThreads) begin
      thread = thread - NumThreads;
    end
    return thread_t'(thread);
  endfunction

  // Committable prefix of each thread
  count_t [NumThreads-1:0] avail;
  count_t [NumThreads-1:0] prefix;
  logic [NumThreads-1:0] head_present;
  logic [NumThreads-1:0] take_intr;
  logic [NumThreads-1:0] take_trap;
  logic [NumThreads-1:0] take_refetch;
  logic [NumThreads-1:0] take_event;
  logic [NumThreads-1:0] candidate;
  weight_t [NumThreads-1:0] weight;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      seq_t count;
      seq_t room;
      logic stop;
      count = tail_i[thread] - head_i[thread];
      room  = limit_valid_i[thread] ? limit_seq_i[thread] - head_i[thread] : count;
      if (room > count) begin
        room = count;
      end
      avail[thread] = (room > seq_t'(Width)) ? count_t'(Width) : count_t'(room);
      head_present[thread] = avail[thread] != '0;

      // Head events, an interrupt wins over an exception
      take_intr[thread] = head_present[thread] && irq_pending_i[thread];
      take_trap[thread] = head_present[thread] && !take_intr[thread] &&
          win_complete_i[thread][0] && win_exception_i[thread][0];
      take_refetch[thread] = head_present[thread] && !take_intr[thread] &&
          win_complete_i[thread][0] && !win_exception_i[thread][0] && win_refetch_i[thread][0];
      take_event[thread] = take_intr[thread] || take_trap[thread] || take_refetch[thread];

      // Stop before a fault, after a mispredict, and around serializing micro-ops
      prefix[thread] = '0;
      stop = take_event[thread];
      for (int slot = 0; slot < Width; slot++) begin
        if (!stop) begin
          if (count_t'(slot) < avail[thread] && win_complete_i[thread][slot] &&
              !win_exception_i[thread][slot] && !win_refetch_i[thread][slot] &&
              !(slot != 0 && win_serialize_i[thread][slot])) begin
            prefix[thread] = count_t'(slot + 1);
            stop = win_serialize_i[thread][slot] || win_mispredict_i[thread][slot];
          end else begin
            stop = 1'b1;
          end
        end
      end

      candidate[thread] = !kill_pending_i[thread] && (take_event[thread] || prefix[thread] != '0);
      weight[thread] = take_event[thread] ? weight_t'(1) : weight_t'(prefix[thread]);
    end
  end

  // Choose the thread
  thread_t rotate_q;
  thread_t rotate_d;
  logic [NumThreads-1:0][PassW-1:0] passed_q;
  logic [NumThreads-1:0][PassW-1:0] passed_d;
  logic [NumThreads-1:0] overdue;
  logic select_valid;
  logic select_kill;
  thread_t select;

  always_comb begin
    logic found;
    weight_t best;
    thread_t thread;

    for (int index = 0; index < NumThreads; index++) begin
      overdue[index] = candidate[index] && passed_q[index] >= PassW'(CommitPassLimit);
    end

    select_kill = kill_pending_i != '0;
    select = rotate_q;
    found = 1'b0;
    best = '0;
    thread = '0;

    // Kills go first, then overdue heads, then the longest prefix
    for (int step = 0; step < NumThreads; step++) begin
      thread = thread_after(rotate_q, step);
      if (select_kill) begin
        if (!found && kill_pending_i[thread]) begin
          found  = 1'b1;
          select = thread;
        end
      end else if (overdue != '0 || static_mode_i) begin
        if (!found && (static_mode_i ? candidate[thread] : overdue[thread])) begin
          found  = 1'b1;
          select = thread;
        end
      end else if (candidate[thread] && weight[thread] > best) begin
        found  = 1'b1;
        best   = weight[thread];
        select = thread;
      end
    end
    select_valid = found;
  end

  // Update the rotating pointer and the pass counters
  always_comb begin
    rotate_d = rotate_q;
    if (select_valid) begin
      rotate_d = thread_after(select, 1);
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      passed_d[thread] = '0;
      if (candidate[thread] && !(select_valid && select == thread_t'(thread))) begin
        passed_d[thread] = (passed_q[thread] == '1) ? passed_q[thread] :
            passed_q[thread] + PassW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
      passed_q <= '0;
    end else begin
      rotate_q <= rotate_d;
      passed_q <= passed_d;
    end
  end

  // Commit the chosen group
  logic group_event;
  count_t group_count;
  logic [Width-1:0] group_slot;

  assign group_event = select_valid && (select_kill || take_event[select]);
  assign group_count = (select_valid && !group_event) ? prefix[select] : '0;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      group_slot[slot] = count_t'(slot) < group_count;
    end
  end

  assign commit_thread_o = select;
  assign commit_valid_o = group_count != '0;
  assign commit_count_o = group_count;
  assign log_pop_o = |(group_slot & win_mispredict_i[select]);
  assign park_o = |(group_slot & win_wfi_i[select]);
  assign event_o = group_event;
  assign event_kill_o = select_valid && select_kill;

  // Register the commit record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_o <= 1'b0;
      rec_thread_o <= '0;
      rec_slot_valid_o <= '0;
      rec_rob_idx_o <= '0;
      rec_dst_class_o <= '{default: RegNone};
      rec_dst_arch_o <= '0;
      rec_dst_o <= '0;
      rec_store_o <= '0;
      rec_mispredict_o <= '0;
      rec_target_o <= '0;
      rec_trap_o <= 1'b0;
      rec_intr_o <= 1'b0;
      rec_refetch_o <= 1'b0;
      rec_kill_o <= 1'b0;
      rec_head_valid_o <= 1'b0;
      rec_cause_o <= '0;
      rec_seq_o <= '0;
      rec_sq_idx_o <= '0;
      commit_release_o <= '0;
    end else begin
      rec_valid_o <= select_valid;
      rec_thread_o <= select;
      rec_slot_valid_o <= group_slot;
      rec_rob_idx_o <= commit_rob_idx_i;
      rec_dst_class_o <= commit_dst_class_i;
      rec_dst_arch_o <= commit_dst_arch_i;
      rec_dst_o <= commit_dst_i;
      rec_store_o <= commit_store_i;
      rec_mispredict_o <= group_slot & win_mispredict_i[select];
      rec_target_o <= log_target_i[select];
      rec_trap_o <= select_valid && !select_kill && take_trap[select];
      rec_intr_o <= select_valid && !select_kill && take_intr[select];
      rec_refetch_o <= select_valid && !select_kill && take_refetch[select];
      rec_kill_o <= select_valid && select_kill;
      rec_head_valid_o <= tail_i[select] != head_i[select];
      rec_cause_o <= take_intr[select] ? IrqCause : commit_cause_i;
      rec_seq_o <= head_i[select];
      rec_sq_idx_o <= (tail_i[select] != head_i[select]) ? commit_sq_idx_i : sq_next_i[select];
      for (int slot = 0; slot < Width; slot++) begin
        commit_release_o[slot].valid  <= group_slot[slot] && commit_dst_class_i[slot] != RegNone;
        commit_release_o[slot].rclass <= commit_dst_class_i[slot];
        commit_release_o[slot].preg   <= commit_dst_old_i[slot];
      end
    end
  end

  // Hold the miss throttle while a missed load waits at the head and for a while after
  logic [NumThreads-1:0] head_miss;
  logic [NumThreads-1:0][MissHoldW-1:0] miss_hold_q;
  logic [NumThreads-1:0][MissHoldW-1:0] miss_hold_d;
  logic [NumThreads-1:0] miss_throttled_q;
  logic [NumThreads-1:0] miss_throttled_d;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      head_miss[thread] = tail_i[thread] != head_i[thread] && win_missed_i[thread][0] &&
          !win_complete_i[thread][0];
      miss_throttled_d[thread] = head_miss[thread] || miss_hold_q[thread] != '0;
      if (head_miss[thread]) begin
        miss_hold_d[thread] = MissHoldW'(MissHold);
      end else if (miss_hold_q[thread] != '0) begin
        miss_hold_d[thread] = miss_hold_q[thread] - MissHoldW'(1);
      end else begin
        miss_hold_d[thread] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_hold_q <= '0;
      miss_throttled_q <= '0;
    end else begin
      miss_hold_q <= miss_hold_d;
      miss_throttled_q <= miss_throttled_d;
    end
  end

  assign miss_throttled_o = miss_throttled_q;

`ifndef SYNTHESIS
  // Expected head of every thread after the commits seen so far
  seq_t [NumThreads-1:0] committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (commit_valid_o) begin
      committed_q[select] <= head_i[select] + seq_t'(group_count);
    end
  end

  logic limit_ok;
  seq_t limit_room;
  assign limit_room = limit_seq_i[select] - head_i[select];
  assign limit_ok   = !limit_valid_i[select] || seq_t'(group_count) <= limit_room;
`endif

  `YSMT_ASSERT(CommitInOrder, commit_valid_o |-> head_i[select] == committed_q[select])
  `YSMT_ASSERT(CommitWithinLimit, commit_valid_o |-> limit_ok)
  `YSMT_ASSERT(CommitOnlyComplete, commit_valid_o |-> (group_slot & ~win_complete_i[select]) == '0)
  `YSMT_ASSERT(
      CommitNoFault,
      commit_valid_o |-> (group_slot & (win_exception_i[select] | win_refetch_i[select])) == '0)
  `YSMT_ASSERT(SerializeAlone,
               commit_valid_o && (group_slot & win_serialize_i[select]) != '0 |-> group_count == 1)
  `YSMT_ASSERT(EventCommitsNothing, event_o |-> !commit_valid_o)
  `YSMT_ASSERT(NoInterruptPastHead, commit_valid_o |-> !irq_pending_i[select])
  `YSMT_ASSERT(NoRecordInReset, !rst_ni |-> !rec_valid_o && commit_release_o == '0, clk_i, 1'b1)

endmodule
