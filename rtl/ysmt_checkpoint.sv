// Map-table checkpoints

`include "ysmt_assert.svh"

module ysmt_checkpoint
  import ysmt_pkg::*;
#(
    parameter int unsigned SnapshotW = (2 * NumArchRegs - 1) * PregW
) (
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic mode_static_i,

    // Free checkpoint for the group in R2
    output logic                              free_valid_o,
    output cp_id_t                            free_id_o,
    output thread_mask_t                      thread_full_o,
    output logic         [NumCheckpoints-1:0] active_o,
    output thread_t      [NumCheckpoints-1:0] owner_o,

    // Allocation at dispatch
    input logic                    alloc_i,
    input thread_t                 alloc_thread_i,
    input seq_t                    alloc_seq_i,
    input logic    [SnapshotW-1:0] alloc_map_i,

    // Releases
    input  cp_release_t                      cp_release_i,
    input  restore_t                         restore_i,
    input  flush_t      [    NumThreads-1:0] flush_i,
    output logic        [NumCheckpoints-1:0] release_o,

    // Snapshot read for a restore, one cycle after restore_i
    output logic                    restore_valid_o,
    output thread_t                 restore_thread_o,
    output logic    [SnapshotW-1:0] restore_map_o
);

  localparam int unsigned CountW = $clog2(NumCheckpoints + 1);

  // Static mode gives every thread an equal part of the pool, so a thread can
  // always find a free checkpoint below its limit whatever the others hold.
  localparam int unsigned DynamicLimit = MaxCheckpointsPerThread;
  localparam int unsigned StaticLimit = StaticCheckpointsPerThread;

  logic [NumCheckpoints-1:0] valid_q;
  logic [NumCheckpoints-1:0] valid_d;
  thread_t [NumCheckpoints-1:0] owner_q;
  seq_t [NumCheckpoints-1:0] seq_q;
  logic restore_valid_q;
  thread_t restore_thread_q;

  // Pick the lowest free checkpoint
  always_comb begin
    free_valid_o = 1'b0;
    free_id_o = '0;
    for (int cp = NumCheckpoints - 1; cp >= 0; cp--) begin
      if (!valid_q[cp]) begin
        free_valid_o = 1'b1;
        free_id_o = CpIdW'(cp);
      end
    end
  end

  // Count checkpoints per thread
  logic [NumThreads-1:0][CountW-1:0] thread_count;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      thread_count[thread] = '0;
      for (int cp = 0; cp < NumCheckpoints; cp++) begin
        if (valid_q[cp] && owner_q[cp] == ThreadW'(thread)) begin
          thread_count[thread] = thread_count[thread] + CountW'(1);
        end
      end
      thread_full_o[thread] = mode_static_i ? thread_count[thread] >= CountW'(StaticLimit) :
          thread_count[thread] >= CountW'(DynamicLimit);
    end
  end

  assign active_o = valid_q;
  assign owner_o  = owner_q;

  // Release on resolution, restore and flushes of the owner
  always_comb begin
    for (int cp = 0; cp < NumCheckpoints; cp++) begin
      release_o[cp] = valid_q[cp] &&
          ((cp_release_i.valid && cp_release_i.cp_id == CpIdW'(cp)) ||
           (restore_i.valid && restore_i.cp_id == CpIdW'(cp)) ||
           (flush_i[owner_q[cp]].valid && flush_i[owner_q[cp]].all) ||
           seq_killed(flush_i[owner_q[cp]], seq_q[cp]));
    end
    valid_d = valid_q & ~release_o;
    if (alloc_i) begin
      valid_d[free_id_o] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      owner_q <= '0;
      seq_q <= '0;
      restore_valid_q <= 1'b0;
      restore_thread_q <= '0;
    end else begin
      valid_q <= valid_d;
      if (alloc_i) begin
        owner_q[free_id_o] <= alloc_thread_i;
        seq_q[free_id_o]   <= alloc_seq_i;
      end
      restore_valid_q  <= restore_i.valid;
      restore_thread_q <= restore_i.thread;
    end
  end

  // Snapshot storage
  ysmt_ram_1r1w #(
      .Depth(NumCheckpoints),
      .DataW(SnapshotW)
  ) u_snapshot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (alloc_i),
      .write_addr_i(free_id_o),
      .write_data_i(alloc_map_i),
      .read_i      (restore_i.valid),
      .read_addr_i (restore_i.cp_id),
      .read_data_o (restore_map_o)
  );

  assign restore_valid_o  = restore_valid_q;
  assign restore_thread_o = restore_thread_q;

  // Assertions
  `YSMT_ASSERT(AllocOnlyWhenFree, alloc_i |-> free_valid_o && !thread_full_o[alloc_thread_i])
  `YSMT_ASSERT(
      ReleaseOnlyActive,
      cp_release_i.valid |-> valid_q[cp_release_i.cp_id] && cp_release_i.cp_id < CpIdW'(NumCheckpoints))
  `YSMT_ASSERT(
      RestoreOnlyActive,
      restore_i.valid |-> valid_q[restore_i.cp_id] && owner_q[restore_i.cp_id] == restore_i.thread)
  `YSMT_ASSERT(RestoreNotWithAlloc,
               restore_i.valid && alloc_i |-> restore_i.thread != alloc_thread_i)

  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_thread_check
    `YSMT_ASSERT(AtMostEightPerThread, thread_count[thread] <= CountW'(DynamicLimit))
  end

  `YSMT_COVER(AllCheckpointsUsed, valid_q == '1)
  `YSMT_COVER(ThreadFull, thread_full_o != '0)
  `YSMT_COVER(ThreadFullStatic, mode_static_i && thread_full_o != '0)

endmodule
