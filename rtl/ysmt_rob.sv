// Reorder buffer storage

`include "ysmt_assert.svh"

module ysmt_rob
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  dispatch_t  dispatch_i,
    output rob_alloc_t rob_alloc_o,

    // Occupancy
    output logic    [NumThreads-1:0][RobCountW-1:0] rob_count_o,
    output logic    [     RobRowW:0]                rob_free_rows_o,
    output logic    [NumThreads-1:0][ RobBankW-1:0] rob_tail_room_o,
    output seq_t    [NumThreads-1:0]                head_o,
    output seq_t    [NumThreads-1:0]                tail_o,
    output sq_idx_t [NumThreads-1:0]                sq_next_o,

    // Completions
    input  cpl_t          [NumCplPorts-1:0] cpl_i,
    input  flush_t        [ NumThreads-1:0] flush_i,
    output logic                            cpl_branch_accept_o,
    // The poison field does not concern the reorder buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  replay_apply_t                   replay_apply_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Head window of every thread, slot 0 at the head
    output logic [NumThreads-1:0][Width-1:0] win_complete_o,
    output logic [NumThreads-1:0][Width-1:0] win_exception_o,
    output logic [NumThreads-1:0][Width-1:0] win_refetch_o,
    output logic [NumThreads-1:0][Width-1:0] win_mispredict_o,
    output logic [NumThreads-1:0][Width-1:0] win_serialize_o,
    output logic [NumThreads-1:0][Width-1:0] win_wfi_o,
    output logic [NumThreads-1:0][Width-1:0] win_missed_o,

    // Commit read port and head advance
    input  thread_t                commit_thread_i,
    input  logic                   commit_valid_i,
    input  count_t                 commit_count_i,
    output rob_idx_t   [Width-1:0] commit_rob_idx_o,
    output reg_class_e [Width-1:0] commit_dst_class_o,
    output areg_t      [Width-1:0] commit_dst_arch_o,
    output preg_t      [Width-1:0] commit_dst_o,
    output preg_t      [Width-1:0] commit_dst_old_o,
    output logic       [Width-1:0] commit_store_o,
    output cause_t                 commit_cause_o,
    output sq_idx_t                commit_sq_idx_o,

    // Tail truncation after a flush
    input logic    [NumThreads-1:0] trunc_valid_i,
    input seq_t    [NumThreads-1:0] trunc_seq_i,
    input sq_idx_t [NumThreads-1:0] trunc_sq_idx_i,

    // Walker read port, slot 0 is the entry just below walk_ptr_i
    input  thread_t                walk_thread_i,
    // The wrap bit does not select storage
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_t                   walk_ptr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_class_e [Width-1:0] walk_dst_class_o,
    output areg_t      [Width-1:0] walk_dst_arch_o,
    output preg_t      [Width-1:0] walk_dst_o,
    output preg_t      [Width-1:0] walk_dst_old_o,

    // Branch read port
    input  rob_idx_t branch_idx_i,
    output logic     branch_has_cp_o,
    output cp_id_t   branch_cp_id_o,
    output sq_idx_t  branch_sq_idx_o,

    // Trace read, one row per bank
    input  logic                    trace_read_i,
    input  rob_row_t [RobBanks-1:0] trace_row_i,
    output xlen_t    [RobBanks-1:0] trace_pc_o,
    output insn_t    [RobBanks-1:0] trace_insn_o,
    output xlen_t    [RobBanks-1:0] trace_pred_npc_o
);

  localparam int unsigned RowSeqW = SeqW - RobBankW;
  localparam int unsigned RingW = RobRowW;
  localparam int unsigned TraceW = 2 * XLen + InsnW;
  localparam int unsigned CplBranch = int'(PortAluBr);

  typedef logic [RowSeqW-1:0] row_seq_t;
  typedef logic [RingW-1:0] ring_idx_t;
  typedef logic [RobBankW-1:0] bank_t;

  // Row ownership
  logic [RobRows-1:0] owner_valid_q;
  logic [RobRows-1:0] owner_valid_d;
  thread_t [RobRows-1:0] owner_thread_q;
  row_seq_t [RobRows-1:0] owner_row_seq_q;
  rob_row_t [NumThreads-1:0][RobRows-1:0] ring_q;

  // Thread queues
  seq_t [NumThreads-1:0] head_q;
  seq_t [NumThreads-1:0] head_d;
  seq_t [NumThreads-1:0] tail_q;
  seq_t [NumThreads-1:0] tail_d;
  sq_idx_t [NumThreads-1:0] sq_next_q;
  sq_idx_t [NumThreads-1:0] sq_next_d;
  logic [RobRowW:0] free_rows_q;
  logic [RobRowW:0] free_rows_d;
  logic release_valid_q;
  logic release_valid_d;
  rob_row_t release_row_q;
  rob_row_t release_row_d;
  logic [NumThreads-1:0] trunc_valid_q;
  seq_t [NumThreads-1:0] trunc_seq_q;

  // Recovery fields
  reg_class_e [RobEntries-1:0] dst_class_q;
  areg_t [RobEntries-1:0] dst_arch_q;
  preg_t [RobEntries-1:0] dst_q;
  preg_t [RobEntries-1:0] dst_old_q;
  logic [RobEntries-1:0] has_cp_q;
  cp_id_t [RobEntries-1:0] cp_id_q;
  sq_idx_t [RobEntries-1:0] sq_idx_q;
  logic [RobEntries-1:0] store_q;
  logic [RobEntries-1:0] branch_q;
  logic [RobEntries-1:0] serialize_q;
  logic [RobEntries-1:0] wfi_q;

  // Completion status
  logic [RobEntries-1:0] complete_q;
  logic [RobEntries-1:0] exception_q;
  cause_t [RobEntries-1:0] cause_q;
  logic [RobEntries-1:0] refetch_q;
  logic [RobEntries-1:0] mispredict_q;
  logic [RobEntries-1:0] missed_q;

  // Row holding a position of a thread
  function automatic rob_row_t ring_row(thread_t thread, ring_idx_t ring_idx);
    return ring_q[thread][ring_idx];
  endfunction

  // Entry index of a bank in a row
  function automatic rob_idx_t entry_idx(rob_row_t row, bank_t bank);
    return {row, bank};
  endfunction

  // Find the lowest free row
  logic free_row_found;
  rob_row_t free_row;

  always_comb begin
    free_row_found = 1'b0;
    free_row = '0;
    for (int row = RobRows - 1; row >= 0; row--) begin
      if (!owner_valid_q[row]) begin
        free_row_found = 1'b1;
        free_row = rob_row_t'(row);
      end
    end
  end

  // Give sequence numbers and entries to the dispatch group
  thread_t disp_thread;
  seq_t disp_tail;
  logic disp_tail_row_open;
  logic [Width-1:0] disp_new_row;
  logic disp_alloc_row;
  row_seq_t disp_alloc_row_seq;
  count_t disp_count;

  assign disp_thread = dispatch_i.thread;
  assign disp_tail = tail_q[disp_thread];
  assign disp_tail_row_open = disp_tail[RobBankW-1:0] != '0;

  always_comb begin
    disp_count = '0;
    disp_alloc_row = 1'b0;
    disp_alloc_row_seq = '0;
    for (int slot = 0; slot < Width; slot++) begin
      rob_alloc_o.seq[slot] = disp_tail + seq_t'(slot);
      disp_new_row[slot] = !disp_tail_row_open ||
          (rob_alloc_o.seq[slot][SeqW-1:RobBankW] != disp_tail[SeqW-1:RobBankW]);
      rob_alloc_o.rob_idx[slot] = entry_idx(
        disp_new_row[slot] ? free_row : ring_row(
          disp_thread, disp_tail[RobBankW+:RingW]
        ),
        rob_alloc_o.seq[slot][RobBankW-1:0]
      );
      if (dispatch_i.valid && dispatch_i.slot[slot].valid) begin
        disp_count = disp_count + count_t'(1);
        if (disp_new_row[slot]) begin
          disp_alloc_row = 1'b1;
          disp_alloc_row_seq = rob_alloc_o.seq[slot][SeqW-1:RobBankW];
        end
      end
    end
  end

  // Map dispatch slots onto banks
  logic [RobBanks-1:0] bank_write;
  rob_row_t [RobBanks-1:0] bank_row;
  disp_uop_t [RobBanks-1:0] bank_uop;

  always_comb begin
    for (int bank = 0; bank < RobBanks; bank++) begin
      bank_t slot;
      slot = bank_t'(bank) - disp_tail[RobBankW-1:0];
      bank_write[bank] = dispatch_i.valid && dispatch_i.slot[slot].valid;
      bank_row[bank] = rob_alloc_o.rob_idx[slot][RobIdxW-1:RobBankW];
      bank_uop[bank] = dispatch_i.slot[slot];
    end
  end

  // Check completions against the entry they name
  logic [NumCplPorts-1:0] cpl_accept;

  always_comb begin
    for (int port = 0; port < NumCplPorts; port++) begin
      rob_row_t row;
      seq_t offset;
      seq_t count;
      row = cpl_i[port].rob_idx[RobIdxW-1:RobBankW];
      offset = cpl_i[port].seq - head_q[cpl_i[port].thread];
      count = tail_q[cpl_i[port].thread] - head_q[cpl_i[port].thread];
      cpl_accept[port] = cpl_i[port].valid && owner_valid_q[row] &&
          owner_thread_q[row] == cpl_i[port].thread &&
          owner_row_seq_q[row] == cpl_i[port].seq[SeqW-1:RobBankW] &&
          cpl_i[port].rob_idx[RobBankW-1:0] == cpl_i[port].seq[RobBankW-1:0] &&
          offset < count && !seq_killed(flush_i[cpl_i[port].thread], cpl_i[port].seq);
    end
  end

  // Mark a live load whose applied status is a miss
  logic miss_accept;

  always_comb begin
    rob_row_t row;
    seq_t offset;
    seq_t count;
    row = replay_apply_i.rob_idx[RobIdxW-1:RobBankW];
    offset = replay_apply_i.seq - head_q[replay_apply_i.thread];
    count = tail_q[replay_apply_i.thread] - head_q[replay_apply_i.thread];
    miss_accept = replay_apply_i.valid && replay_apply_i.status == LoadMiss &&
        owner_valid_q[row] && owner_thread_q[row] == replay_apply_i.thread &&
        owner_row_seq_q[row] == replay_apply_i.seq[SeqW-1:RobBankW] &&
        replay_apply_i.rob_idx[RobBankW-1:0] == replay_apply_i.seq[RobBankW-1:0] &&
        offset < count && !seq_killed(flush_i[replay_apply_i.thread], replay_apply_i.seq);
  end

  // Keep the rows under the head of every thread in registers, one per bank
  // A commit moves each bank on by at most one row, so the row after the current one is
  // looked up from registered state and the commit count picks it late. A ring slot
  // written in the same cycle is passed on directly.
  rob_row_t  [NumThreads-1:0][RobBanks-1:0] head_row_q;
  rob_row_t  [NumThreads-1:0][RobBanks-1:0] head_row_d;
  ring_idx_t [NumThreads-1:0][RobBanks-1:0] head_ring;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int bank = 0; bank < RobBanks; bank++) begin
        bank_t slot;
        rob_row_t stay_row;
        rob_row_t next_row;
        logic advance;

        head_ring[thread][bank] = head_q[thread][RobBankW+:RingW] +
            ring_idx_t'(bank_t'(bank) < head_q[thread][RobBankW-1:0]);
        slot = bank_t'(bank) - head_q[thread][RobBankW-1:0];
        stay_row = head_row_q[thread][bank];
        next_row = ring_row(thread_t'(thread), head_ring[thread][bank] + ring_idx_t'(1));

        // Pass on a row allocated now
        if (disp_alloc_row && disp_thread == thread_t'(thread)) begin
          if (disp_alloc_row_seq[RingW-1:0] == head_ring[thread][bank]) begin
            stay_row = free_row;
          end
          if (disp_alloc_row_seq[RingW-1:0] == head_ring[thread][bank] + ring_idx_t'(1)) begin
            next_row = free_row;
          end
        end

        advance = commit_valid_i && commit_thread_i == thread_t'(thread) &&
            count_t'(slot) < commit_count_i;
        head_row_d[thread][bank] = advance ? next_row : stay_row;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_row_q <= '0;
    end else begin
      head_row_q <= head_row_d;
    end
  end

  // Advance heads and tails
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    sq_next_d = sq_next_q;
    release_valid_d = 1'b0;
    release_row_d = head_row_q[commit_thread_i][head_q[commit_thread_i][RobBankW-1:0]];

    if (commit_valid_i) begin
      head_d[commit_thread_i] = head_q[commit_thread_i] + seq_t'(commit_count_i);
      release_valid_d = head_d[commit_thread_i][SeqW-1:RobBankW] !=
          head_q[commit_thread_i][SeqW-1:RobBankW];
    end

    if (dispatch_i.valid) begin
      tail_d[disp_thread] = disp_tail + seq_t'(disp_count);
      for (int slot = 0; slot < Width; slot++) begin
        if (dispatch_i.slot[slot].valid) begin
          sq_next_d[disp_thread] = dispatch_i.slot[slot].sq_idx +
              sq_idx_t'(dispatch_i.slot[slot].uop_class == UopStore);
        end
      end
    end

    for (int thread = 0; thread < NumThreads; thread++) begin
      if (trunc_valid_i[thread]) begin
        tail_d[thread] = trunc_seq_i[thread];
        sq_next_d[thread] = trunc_sq_idx_i[thread];
      end
    end
  end

  // Release rows past a truncation and the row the head has left
  // Rows past a truncation are released one cycle after it, from registered state, to keep
  // the recovery paths off the row count. The free row is taken from owner_valid_q, so a
  // row waiting for its release is never allocated, and a row allocated in that cycle wins
  // over the release.
  logic [RobRows-1:0] trunc_release;

  always_comb begin
    owner_valid_d = owner_valid_q;
    for (int row = 0; row < RobRows; row++) begin
      seq_t first;
      seq_t distance;
      first = {owner_row_seq_q[row], {RobBankW{1'b0}}};
      distance = first - trunc_seq_q[owner_thread_q[row]];
      trunc_release[row] = owner_valid_q[row] && trunc_valid_q[owner_thread_q[row]] &&
          !distance[SeqW-1];
      if (trunc_release[row]) begin
        owner_valid_d[row] = 1'b0;
      end
    end
    if (release_valid_q) begin
      owner_valid_d[release_row_q] = 1'b0;
    end
    if (disp_alloc_row) begin
      owner_valid_d[free_row] = 1'b1;
    end
  end

  always_comb begin
    free_rows_d = '0;
    for (int row = 0; row < RobRows; row++) begin
      free_rows_d = free_rows_d + (RobRowW + 1)'(!owner_valid_d[row]);
    end
  end

  // Queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      sq_next_q <= '0;
      free_rows_q <= (RobRowW + 1)'(RobRows);
      release_valid_q <= 1'b0;
      release_row_q <= '0;
      trunc_valid_q <= '0;
      trunc_seq_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      sq_next_q <= sq_next_d;
      free_rows_q <= free_rows_d;
      release_valid_q <= release_valid_d;
      release_row_q <= release_row_d;
      trunc_valid_q <= trunc_valid_i;
      trunc_seq_q <= trunc_seq_i;
    end
  end

  // Row owners and rings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
      owner_thread_q <= '0;
      owner_row_seq_q <= '0;
      ring_q <= '0;
    end else begin
      owner_valid_q <= owner_valid_d;
      if (disp_alloc_row) begin
        owner_thread_q[free_row] <= disp_thread;
        owner_row_seq_q[free_row] <= disp_alloc_row_seq;
        ring_q[disp_thread][disp_alloc_row_seq[RingW-1:0]] <= free_row;
      end
    end
  end

  // Write recovery fields at dispatch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_class_q <= '{default: RegNone};
      dst_arch_q <= '0;
      dst_q <= '0;
      dst_old_q <= '0;
      has_cp_q <= '0;
      cp_id_q <= '0;
      sq_idx_q <= '0;
      store_q <= '0;
      branch_q <= '0;
      serialize_q <= '0;
      wfi_q <= '0;
    end else begin
      for (int bank = 0; bank < RobBanks; bank++) begin
        if (bank_write[bank]) begin
          dst_class_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].dst_class;
          dst_arch_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].dst_arch;
          dst_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].dst;
          dst_old_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].dst_old;
          has_cp_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].has_cp;
          cp_id_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].cp_id;
          sq_idx_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].sq_idx;
          store_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].uop_class == UopStore;
          branch_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].branch;
          serialize_q[entry_idx(
              bank_row[bank], bank_t'(bank)
          )] <= bank_uop[bank].serialize || bank_uop[bank].wfi;
          wfi_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].wfi;
        end
      end
    end
  end

  // Write completion status, dispatch overrides
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
      exception_q <= '0;
      cause_q <= '0;
      refetch_q <= '0;
      mispredict_q <= '0;
      missed_q <= '0;
    end else begin
      for (int port = 0; port < NumCplPorts; port++) begin
        if (cpl_accept[port]) begin
          complete_q[cpl_i[port].rob_idx] <= 1'b1;
          exception_q[cpl_i[port].rob_idx] <= cpl_i[port].exception;
          cause_q[cpl_i[port].rob_idx] <= cpl_i[port].cause;
          refetch_q[cpl_i[port].rob_idx] <= cpl_i[port].refetch;
          mispredict_q[cpl_i[port].rob_idx] <= cpl_i[port].mispredict;
        end
      end
      if (miss_accept) begin
        missed_q[replay_apply_i.rob_idx] <= 1'b1;
      end
      for (int bank = 0; bank < RobBanks; bank++) begin
        if (bank_write[bank]) begin
          // Micro-ops bound to no port complete at dispatch
          complete_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].port == PortNone;
          exception_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].exception;
          cause_q[entry_idx(bank_row[bank], bank_t'(bank))] <= bank_uop[bank].cause;
          refetch_q[entry_idx(bank_row[bank], bank_t'(bank))] <= 1'b0;
          mispredict_q[entry_idx(bank_row[bank], bank_t'(bank))] <= 1'b0;
          missed_q[entry_idx(bank_row[bank], bank_t'(bank))] <= 1'b0;
        end
      end
    end
  end

  // Read the head window of every thread bank by bank
  always_comb begin
    win_complete_o = '0;
    win_exception_o = '0;
    win_refetch_o = '0;
    win_mispredict_o = '0;
    win_serialize_o = '0;
    win_wfi_o = '0;
    win_missed_o = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int bank = 0; bank < RobBanks; bank++) begin
        bank_t slot;
        rob_idx_t idx;
        slot = bank_t'(bank) - head_q[thread][RobBankW-1:0];
        idx = entry_idx(head_row_q[thread][bank], bank_t'(bank));
        win_complete_o[thread][slot] = complete_q[idx];
        win_exception_o[thread][slot] = exception_q[idx];
        win_refetch_o[thread][slot] = refetch_q[idx];
        win_mispredict_o[thread][slot] = mispredict_q[idx];
        win_serialize_o[thread][slot] = serialize_q[idx];
        win_wfi_o[thread][slot] = wfi_q[idx];
        win_missed_o[thread][slot] = missed_q[idx];
      end
    end
  end

  // Read the commit group of the chosen thread bank by bank
  cause_t  [RobBanks-1:0] bank_cause;
  sq_idx_t [RobBanks-1:0] bank_sq_idx;

  always_comb begin
    commit_rob_idx_o = '0;
    commit_dst_class_o = '{default: RegNone};
    commit_dst_arch_o = '0;
    commit_dst_o = '0;
    commit_dst_old_o = '0;
    commit_store_o = '0;
    for (int bank = 0; bank < RobBanks; bank++) begin
      bank_t slot;
      rob_idx_t idx;
      slot = bank_t'(bank) - head_q[commit_thread_i][RobBankW-1:0];
      idx = entry_idx(head_row_q[commit_thread_i][bank], bank_t'(bank));
      bank_cause[bank] = cause_q[idx];
      bank_sq_idx[bank] = sq_idx_q[idx];
      commit_rob_idx_o[slot] = idx;
      commit_dst_class_o[slot] = dst_class_q[idx];
      commit_dst_arch_o[slot] = dst_arch_q[idx];
      commit_dst_o[slot] = dst_q[idx];
      commit_dst_old_o[slot] = dst_old_q[idx];
      commit_store_o[slot] = store_q[idx];
    end
    commit_cause_o  = bank_cause[head_q[commit_thread_i][RobBankW-1:0]];
    commit_sq_idx_o = bank_sq_idx[head_q[commit_thread_i][RobBankW-1:0]];
  end

  // Read the four entries below the walk pointer bank by bank
  always_comb begin
    walk_dst_class_o = '{default: RegNone};
    walk_dst_arch_o = '0;
    walk_dst_o = '0;
    walk_dst_old_o = '0;
    for (int bank = 0; bank < RobBanks; bank++) begin
      bank_t slot;
      ring_idx_t ring;
      rob_idx_t idx;
      slot = walk_ptr_i[RobBankW-1:0] - bank_t'(bank + 1);
      ring = walk_ptr_i[RobBankW+:RingW] - ring_idx_t'(bank_t'(bank) >= walk_ptr_i[RobBankW-1:0]);
      idx = entry_idx(ring_row(walk_thread_i, ring), bank_t'(bank));
      walk_dst_class_o[slot] = dst_class_q[idx];
      walk_dst_arch_o[slot] = dst_arch_q[idx];
      walk_dst_o[slot] = dst_q[idx];
      walk_dst_old_o[slot] = dst_old_q[idx];
    end
  end

  assign cpl_branch_accept_o = cpl_accept[CplBranch];
  assign branch_has_cp_o = has_cp_q[branch_idx_i];
  assign branch_cp_id_o = cp_id_q[branch_idx_i];
  assign branch_sq_idx_o = sq_idx_q[branch_idx_i];

  // Trace fields, one RAM per bank
  for (genvar bank = 0; bank < RobBanks; bank++) begin : g_trace
    logic [TraceW-1:0] write_data;
    logic [TraceW-1:0] read_data;

    assign write_data = {bank_uop[bank].pc, bank_uop[bank].insn, bank_uop[bank].pred_npc};

    ysmt_ram_1r1w #(
        .Depth(RobRows),
        .DataW(TraceW)
    ) u_trace_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_i     (bank_write[bank]),
        .write_addr_i(bank_row[bank]),
        .write_data_i(write_data),
        .read_i      (trace_read_i),
        .read_addr_i (trace_row_i[bank]),
        .read_data_o (read_data)
    );

    assign trace_pc_o[bank] = read_data[TraceW-1-:XLen];
    assign trace_insn_o[bank] = read_data[XLen+:InsnW];
    assign trace_pred_npc_o[bank] = read_data[XLen-1:0];
  end

  // Occupancy outputs
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      rob_count_o[thread] = RobCountW'(tail_q[thread] - head_q[thread]);
      rob_tail_room_o[thread] = RobBankW'(RobBanks) - tail_q[thread][RobBankW-1:0];
    end
  end

  assign rob_free_rows_o = free_rows_q;
  assign head_o = head_q;
  assign tail_o = tail_q;
  assign sq_next_o = sq_next_q;

`ifndef SYNTHESIS
  // Commit stays inside the queue and below a truncation
  logic commit_within_queue;
  logic commit_below_trunc;

  assign commit_within_queue = seq_t'(commit_count_i) <=
      tail_q[commit_thread_i] - head_q[commit_thread_i];
  assign commit_below_trunc = seq_t'(commit_count_i) <=
      trunc_seq_i[commit_thread_i] - head_q[commit_thread_i];

  // Completions the environment may present
  logic [NumCplPorts-1:0] cpl_live;

  always_comb begin
    for (int port = 0; port < NumCplPorts; port++) begin
      cpl_live[port] = cpl_i[port].valid &&
          !seq_killed(flush_i[cpl_i[port].thread], cpl_i[port].seq);
    end
  end

  // Every ring slot in use points at a row owned by its thread with the right position
  logic rings_consistent;
  logic [RobRowW+1:0] rows_in_rings;
  logic [RobRowW+1:0] rows_owned;
  logic [RobRowW+1:0] rows_truncated;
  logic head_rows_match;

  always_comb begin
    head_rows_match = 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int bank = 0; bank < RobBanks; bank++) begin
        if (head_row_q[thread][bank] != ring_row(thread_t'(thread), head_ring[thread][bank])) begin
          head_rows_match = 1'b0;
        end
      end
    end
  end

  always_comb begin
    rings_consistent = 1'b1;
    rows_in_rings = '0;
    rows_owned = '0;
    rows_truncated = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      row_seq_t first;
      row_seq_t last;
      row_seq_t rows;
      first = head_q[thread][SeqW-1:RobBankW];
      last = tail_q[thread][SeqW-1:RobBankW] + row_seq_t'(tail_q[thread][RobBankW-1:0] != '0);
      rows = last - first;
      rows_in_rings = rows_in_rings + (RobRowW + 2)'(rows);
      for (int step = 0; step < RobRows; step++) begin
        row_seq_t row_seq;
        rob_row_t row;
        row_seq = first + row_seq_t'(step);
        row = ring_q[thread][row_seq[RingW-1:0]];
        if (row_seq_t'(step) < rows) begin
          if (!owner_valid_q[row] || owner_thread_q[row] != thread_t'(thread) ||
              owner_row_seq_q[row] != row_seq) begin
            rings_consistent = 1'b0;
          end
        end
      end
    end
    for (int row = 0; row < RobRows; row++) begin
      rows_owned = rows_owned + (RobRowW + 2)'(owner_valid_q[row]);
      rows_truncated = rows_truncated + (RobRowW + 2)'(trunc_release[row]);
    end
  end
`endif

  // Rows waiting for their release count as owned
  `YSMT_ASSERT(RowOwnedOnce, rings_consistent)
  `YSMT_ASSERT(NoRowLeak,
               rows_owned == rows_in_rings + rows_truncated + (RobRowW + 2)'(release_valid_q))
  `YSMT_ASSERT(HeadRowNotTruncated, release_valid_q |-> !trunc_release[release_row_q])
  `YSMT_ASSERT(HeadRowsMatchRing, head_rows_match)
  `YSMT_ASSERT(FreeRowsMatch, free_rows_q == (RobRowW + 1)'(RobRows) - (RobRowW + 1)'(rows_owned))
  `YSMT_ASSERT(AllocFromFreeRow, disp_alloc_row |-> free_row_found)
  `YSMT_ASSERT(DispatchNotTruncated, dispatch_i.valid |-> !trunc_valid_i[disp_thread])
  `YSMT_ASSERT(DispatchNotFlushed, dispatch_i.valid |-> !flush_i[disp_thread].valid)
  `YSMT_ASSERT(CommitWithinQueue, commit_valid_i |-> commit_within_queue)
  `YSMT_ASSERT(CommitBelowTruncation,
               commit_valid_i && trunc_valid_i[commit_thread_i] |-> commit_below_trunc)
  `YSMT_ASSERT(CountInRange, rob_count_o[0] <= RobCountW'(RobEntries))
  `YSMT_ASSERT(CompletionMatchesEntry, cpl_live == cpl_accept)
  `YSMT_ASSERT(
      MispredictOnBranch,
      cpl_accept[CplBranch] && cpl_i[CplBranch].mispredict |-> branch_q[cpl_i[CplBranch].rob_idx])

endmodule
