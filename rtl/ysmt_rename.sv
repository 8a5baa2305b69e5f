// Rename stages R1 and R2

`include "ysmt_assert.svh"

module ysmt_rename
  import ysmt_pkg::*;
#(
    localparam int unsigned NumSources = 2 * Width,
    localparam int unsigned SnapshotW  = (2 * NumArchRegs - 1) * PregW
) (
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Admitted group in R1
    input logic                r1_valid_i,
    input thread_t             r1_thread_i,
    input count_t              r1_count_i,
    input fe_uop_t [Width-1:0] r1_uop_i,
    input port_e   [Width-1:0] r1_port_i,
    input logic    [Width-1:0] r1_int_dst_i,
    input logic    [Width-1:0] r1_fp_dst_i,

    // Free-list heads and maps
    input preg_t [     Width-1:0]                  int_cand_i,
    input preg_t [     Width-1:0]                  fp_cand_i,
    input preg_t [NumThreads-1:0][NumArchRegs-1:0] int_map_i,
    input preg_t [NumThreads-1:0][NumArchRegs-1:0] fp_map_i,

    // Busy-table reads of the R2 sources
    output preg_t   [NumSources-1:0] src_preg_o,
    input  logic    [NumSources-1:0] int_ready_i,
    input  logic    [NumSources-1:0] fp_ready_i,
    input  poison_t [NumSources-1:0] int_poison_i,
    input  poison_t [NumSources-1:0] fp_poison_i,

    // Checkpoints, store indices, ROB positions and flushes
    input logic                              cp_free_valid_i,
    input cp_id_t                            cp_free_id_i,
    input thread_mask_t                      cp_thread_full_i,
    input logic         [NumCheckpoints-1:0] cp_active_i,
    input thread_t      [NumCheckpoints-1:0] cp_owner_i,
    input sq_idx_t      [    NumThreads-1:0] sq_tail_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the sequence of the branch slot is used here
    input rob_alloc_t                        rob_alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input flush_t       [    NumThreads-1:0] flush_i,

    // Dispatch at the end of R2
    output dispatch_t                                     dispatch_o,
    output logic      [    Width-1:0]                     map_write_o,
    output logic      [    Width-1:0]                     int_busy_o,
    output logic      [    Width-1:0]                     fp_busy_o,
    output logic      [    Width-1:0][NumCheckpoints-1:0] int_mask_set_o,
    output logic      [    Width-1:0][NumCheckpoints-1:0] fp_mask_set_o,
    output logic                                          cp_alloc_o,
    output seq_t                                          cp_alloc_seq_o,
    output logic      [SnapshotW-1:0]                     cp_alloc_map_o,

    // Registers of a squashed R2 group
    output preg_release_t [Width-1:0] squash_release_o
);

  typedef struct packed {
    fe_uop_t    uop;
    port_e      port;
    reg_class_e dst_class;
    preg_t      dst;
    preg_t      dst_old;
    preg_t      src1;
    logic       src1_local;
    preg_t      src2;
    logic       src2_local;
  } r2_slot_t;

  logic r2_valid_q;
  thread_t r2_thread_q;
  logic [Width-1:0] r2_slot_valid_q;
  r2_slot_t [Width-1:0] r2_slot_q;
  r2_slot_t [Width-1:0] r1_slot;

  // Destination class and new register of every R1 slot
  reg_class_e [Width-1:0] r1_dst_class;
  preg_t [Width-1:0] r1_dst;

  always_comb begin
    int unsigned int_index;
    int unsigned fp_index;
    int_index = 0;
    fp_index  = 0;
    for (int slot = 0; slot < Width; slot++) begin
      r1_dst_class[slot] = RegNone;
      r1_dst[slot] = '0;
      if (r1_int_dst_i[slot]) begin
        r1_dst_class[slot] = RegInt;
        r1_dst[slot] = int_cand_i[int_index];
        int_index++;
      end else if (r1_fp_dst_i[slot]) begin
        r1_dst_class[slot] = RegFp;
        r1_dst[slot] = fp_cand_i[fp_index];
        fp_index++;
      end
    end
  end

  // Read the map with bypass from the R2 group of the same thread
  function automatic preg_t map_read(reg_class_e rclass, areg_t arch, preg_t int_value,
                                     preg_t fp_value, logic bypass, r2_slot_t [Width-1:0] r2_slot,
                                     logic [Width-1:0] r2_slot_valid);
    preg_t value;
    value = (rclass == RegFp) ? fp_value : int_value;
    if (bypass) begin
      for (int slot = 0; slot < Width; slot++) begin
        if (r2_slot_valid[slot] && r2_slot[slot].dst_class == rclass &&
            r2_slot[slot].uop.dst == arch) begin
          value = r2_slot[slot].dst;
        end
      end
    end
    return value;
  endfunction

  logic r2_bypass;

  assign r2_bypass = r2_valid_q && r2_thread_q == r1_thread_i;

  always_comb begin
    reg_class_e rclass;
    areg_t arch;
    preg_t value;
    logic local_value;
    for (int slot = 0; slot < Width; slot++) begin
      r1_slot[slot].uop = r1_uop_i[slot];
      r1_slot[slot].port = r1_port_i[slot];
      r1_slot[slot].dst_class = r1_dst_class[slot];
      r1_slot[slot].dst = r1_dst[slot];

      // Sources
      for (int source = 0; source < 2; source++) begin
        rclass = (source == 0) ? r1_uop_i[slot].src1_class : r1_uop_i[slot].src2_class;
        arch = (source == 0) ? r1_uop_i[slot].src1 : r1_uop_i[slot].src2;
        value = map_read(
          rclass,
          arch,
          int_map_i[r1_thread_i][arch],
          fp_map_i[r1_thread_i][arch],
          r2_bypass,
          r2_slot_q,
          r2_slot_valid_q
        );
        local_value = 1'b0;
        for (int older = 0; older < slot; older++) begin
          if (r1_dst_class[older] == rclass && r1_uop_i[older].dst == arch) begin
            value = r1_dst[older];
            local_value = 1'b1;
          end
        end
        if (rclass == RegNone || (rclass == RegInt && arch == '0)) begin
          value = '0;
          local_value = 1'b0;
        end
        if (source == 0) begin
          r1_slot[slot].src1 = value;
          r1_slot[slot].src1_local = local_value;
        end else begin
          r1_slot[slot].src2 = value;
          r1_slot[slot].src2_local = local_value;
        end
      end

      // Previous mapping of the destination
      rclass = r1_dst_class[slot];
      arch = r1_uop_i[slot].dst;
      value = map_read(
        rclass,
        arch,
        int_map_i[r1_thread_i][arch],
        fp_map_i[r1_thread_i][arch],
        r2_bypass,
        r2_slot_q,
        r2_slot_valid_q
      );
      for (int older = 0; older < slot; older++) begin
        if (r1_dst_class[older] == rclass && r1_uop_i[older].dst == arch) begin
          value = r1_dst[older];
        end
      end
      r1_slot[slot].dst_old = (rclass == RegNone) ? '0 : value;
    end
  end

  // R2 pipeline register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r2_thread_q <= '0;
      r2_slot_valid_q <= '0;
    end else begin
      r2_valid_q  <= r1_valid_i;
      r2_thread_q <= r1_thread_i;
      for (int slot = 0; slot < Width; slot++) begin
        r2_slot_valid_q[slot] <= r1_valid_i && (32'(r1_count_i) > slot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_valid_i) begin
      r2_slot_q <= r1_slot;
    end
  end

  // Squash the R2 group on a flush of its thread
  logic r2_live;
  logic [Width-1:0] slot_live;

  assign r2_live = r2_valid_q && !flush_i[r2_thread_q].valid;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      slot_live[slot] = r2_live && r2_slot_valid_q[slot];
      squash_release_o[slot].valid = r2_valid_q && !r2_live && r2_slot_valid_q[slot] &&
          r2_slot_q[slot].dst_class != RegNone;
      squash_release_o[slot].rclass = r2_slot_q[slot].dst_class;
      squash_release_o[slot].preg = r2_slot_q[slot].dst;
    end
  end

  // Read source readiness
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      src_preg_o[2*slot]   = r2_slot_q[slot].src1;
      src_preg_o[2*slot+1] = r2_slot_q[slot].src2;
    end
  end

  function automatic logic source_ready(reg_class_e rclass, logic local_value, logic int_ready,
                                        logic fp_ready);
    logic ready;
    unique case (rclass)
      RegInt:  ready = int_ready;
      RegFp:   ready = fp_ready;
      default: ready = 1'b1;
    endcase
    return ready && !local_value;
  endfunction

  // Poison of a ready source, none for a source written in the same group
  function automatic poison_t source_poison(reg_class_e rclass, logic local_value,
                                            poison_t int_poison, poison_t fp_poison);
    poison_t poison;
    unique case (rclass)
      RegInt:  poison = int_poison;
      RegFp:   poison = fp_poison;
      default: poison = '0;
    endcase
    return local_value ? '0 : poison;
  endfunction

  // Find the branch slot and take a checkpoint for it
  logic [Width-1:0] branch_slots;
  logic has_branch;
  int unsigned branch_slot;
  logic take_cp;

  always_comb begin
    branch_slot = 0;
    for (int slot = Width - 1; slot >= 0; slot--) begin
      branch_slots[slot] = r2_slot_valid_q[slot] && r2_slot_q[slot].uop.branch &&
          !r2_slot_q[slot].uop.exception;
      if (branch_slots[slot]) begin
        branch_slot = slot;
      end
    end
    has_branch = branch_slots != '0;
    take_cp = r2_live && has_branch && cp_free_valid_i && !cp_thread_full_i[r2_thread_q];
  end

  // Snapshot the map as it stands after the branch
  always_comb begin
    preg_t [NumArchRegs-1:1] int_snapshot;
    preg_t [NumArchRegs-1:0] fp_snapshot;
    int_snapshot = int_map_i[r2_thread_q][NumArchRegs-1:1];
    fp_snapshot  = fp_map_i[r2_thread_q];
    for (int slot = 0; slot < Width; slot++) begin
      if (r2_slot_valid_q[slot] && slot <= branch_slot) begin
        for (int arch = 1; arch < NumArchRegs; arch++) begin
          if (r2_slot_q[slot].dst_class == RegInt && r2_slot_q[slot].uop.dst == ArchRegW'(arch)) begin
            int_snapshot[arch] = r2_slot_q[slot].dst;
          end
        end
        if (r2_slot_q[slot].dst_class == RegFp) begin
          fp_snapshot[r2_slot_q[slot].uop.dst] = r2_slot_q[slot].dst;
        end
      end
    end
    cp_alloc_map_o = {fp_snapshot, int_snapshot};
  end

  assign cp_alloc_o = take_cp;
  assign cp_alloc_seq_o = rob_alloc_i.seq[branch_slot];

  // Add dispatched registers to the allocation masks
  always_comb begin
    logic [NumCheckpoints-1:0] thread_masks;
    logic [NumCheckpoints-1:0] new_mask;
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      thread_masks[cp] = cp_active_i[cp] && cp_owner_i[cp] == r2_thread_q;
    end
    new_mask = '0;
    new_mask[cp_free_id_i] = take_cp;
    for (int slot = 0; slot < Width; slot++) begin
      int_mask_set_o[slot] = '0;
      fp_mask_set_o[slot]  = '0;
      if (slot_live[slot] && r2_slot_q[slot].dst_class == RegInt) begin
        int_mask_set_o[slot] = thread_masks | (slot > branch_slot ? new_mask : '0);
      end
      if (slot_live[slot] && r2_slot_q[slot].dst_class == RegFp) begin
        fp_mask_set_o[slot] = thread_masks | (slot > branch_slot ? new_mask : '0);
      end
    end
  end

  // Build the dispatched group
  always_comb begin
    sq_idx_t sq_idx;
    sq_idx = sq_tail_i[r2_thread_q];
    dispatch_o.valid = r2_live;
    dispatch_o.thread = r2_thread_q;
    for (int slot = 0; slot < Width; slot++) begin
      dispatch_o.slot[slot].valid = slot_live[slot];
      dispatch_o.slot[slot].uop_class = r2_slot_q[slot].uop.uop_class;
      dispatch_o.slot[slot].port = r2_slot_q[slot].port;
      dispatch_o.slot[slot].pc = r2_slot_q[slot].uop.pc;
      dispatch_o.slot[slot].insn = r2_slot_q[slot].uop.insn;
      dispatch_o.slot[slot].pred_npc = r2_slot_q[slot].uop.pred_npc;
      dispatch_o.slot[slot].branch = r2_slot_q[slot].uop.branch;
      dispatch_o.slot[slot].serialize = r2_slot_q[slot].uop.serialize;
      dispatch_o.slot[slot].wfi = r2_slot_q[slot].uop.wfi;
      dispatch_o.slot[slot].exception = r2_slot_q[slot].uop.exception;
      dispatch_o.slot[slot].cause = r2_slot_q[slot].uop.cause;
      dispatch_o.slot[slot].dst_class = r2_slot_q[slot].dst_class;
      dispatch_o.slot[slot].dst_arch = r2_slot_q[slot].uop.dst;
      dispatch_o.slot[slot].dst = r2_slot_q[slot].dst;
      dispatch_o.slot[slot].dst_old = r2_slot_q[slot].dst_old;
      dispatch_o.slot[slot].src1_class = r2_slot_q[slot].uop.src1_class;
      dispatch_o.slot[slot].src1 = r2_slot_q[slot].src1;
      dispatch_o.slot[slot].src1_ready = source_ready(
        r2_slot_q[slot].uop.src1_class,
        r2_slot_q[slot].src1_local,
        int_ready_i[2*slot],
        fp_ready_i[2*slot]
      );
      dispatch_o.slot[slot].src1_poison = source_poison(
        r2_slot_q[slot].uop.src1_class,
        r2_slot_q[slot].src1_local,
        int_poison_i[2*slot],
        fp_poison_i[2*slot]
      );
      dispatch_o.slot[slot].src2_class = r2_slot_q[slot].uop.src2_class;
      dispatch_o.slot[slot].src2 = r2_slot_q[slot].src2;
      dispatch_o.slot[slot].src2_ready = source_ready(
        r2_slot_q[slot].uop.src2_class,
        r2_slot_q[slot].src2_local,
        int_ready_i[2*slot+1],
        fp_ready_i[2*slot+1]
      );
      dispatch_o.slot[slot].src2_poison = source_poison(
        r2_slot_q[slot].uop.src2_class,
        r2_slot_q[slot].src2_local,
        int_poison_i[2*slot+1],
        fp_poison_i[2*slot+1]
      );
      dispatch_o.slot[slot].has_cp = take_cp && slot == branch_slot;
      dispatch_o.slot[slot].cp_id = cp_free_id_i;
      dispatch_o.slot[slot].sq_idx = sq_idx;
      if (r2_slot_valid_q[slot] && r2_slot_q[slot].uop.uop_class == UopStore &&
          !r2_slot_q[slot].uop.exception) begin
        sq_idx = sq_idx + SqIdxW'(1);
      end
    end
  end

  // Map and busy-table writes
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      map_write_o[slot] = slot_live[slot] && r2_slot_q[slot].dst_class != RegNone;
      int_busy_o[slot]  = slot_live[slot] && r2_slot_q[slot].dst_class == RegInt;
      fp_busy_o[slot]   = slot_live[slot] && r2_slot_q[slot].dst_class == RegFp;
    end
  end

  // Assertions
  `YSMT_ASSERT(R1CountInRange, r1_valid_i |-> r1_count_i != '0 && r1_count_i <= count_t'(Width))
  `YSMT_ASSERT(R2SlotsContiguous, r2_slot_valid_q == '0 || $onehot(r2_slot_valid_q + Width'(1))
               || r2_slot_valid_q == '1)
  `YSMT_ASSERT(R2ValidHasSlots, r2_valid_q |-> r2_slot_valid_q[0])
  `YSMT_ASSERT(DispatchSlotsContiguous, dispatch_o.valid |-> dispatch_o.slot[0].valid)
  `YSMT_ASSERT(NoDispatchInFlushCycle, dispatch_o.valid |-> !flush_i[dispatch_o.thread].valid)
  `YSMT_ASSERT(OneBranchPerGroup, $onehot0(branch_slots))
  `YSMT_COVER(SquashInR2, r2_valid_q && !r2_live)
  `YSMT_COVER(CheckpointTaken, take_cp)
  `YSMT_COVER(BranchWithoutCheckpoint, r2_live && has_branch && !take_cp)

endmodule
