// Register map tables

`include "ysmt_assert.svh"

module ysmt_map_table
  import ysmt_pkg::*;
#(
    // Threads whose maps are held, fewer only in the reduced layout
    parameter  int unsigned HeldThreads = NumThreads,
    localparam int unsigned SnapshotW   = (2 * NumArchRegs - 1) * PregW
) (
    input logic clk_i,
    // Assertions sample rst_ni as well
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Writes of the dispatched group, later slots win
    input logic                   disp_valid_i,
    input thread_t                disp_thread_i,
    input logic       [Width-1:0] disp_write_i,
    input reg_class_e [Width-1:0] disp_class_i,
    input areg_t      [Width-1:0] disp_arch_i,
    input preg_t      [Width-1:0] disp_preg_i,

    // Walk-back step
    input walk_t walk_i,

    // Checkpoint restore, packed as fp 31..0 above int 31..1
    input logic                    restore_valid_i,
    input thread_t                 restore_thread_i,
    input logic    [SnapshotW-1:0] restore_map_i,

    // Current maps, entry 0 of the integer map is physical register 0
    output preg_t [NumThreads-1:0][NumArchRegs-1:0] int_map_o,
    output preg_t [NumThreads-1:0][NumArchRegs-1:0] fp_map_o
);

  preg_t [NumThreads-1:0][NumArchRegs-1:1] int_map_q;
  preg_t [NumThreads-1:0][NumArchRegs-1:1] int_map_d;
  preg_t [NumThreads-1:0][NumArchRegs-1:0] fp_map_q;
  preg_t [NumThreads-1:0][NumArchRegs-1:0] fp_map_d;

  // Reset maps, every thread on its own fixed registers
  function automatic preg_t int_reset_map(int unsigned thread, int unsigned arch);
    return PregW'(1 + (NumArchRegs - 1) * thread + arch - 1);
  endfunction

  function automatic preg_t fp_reset_map(int unsigned thread, int unsigned arch);
    return PregW'(NumArchRegs * thread + arch);
  endfunction

  always_comb begin
    int_map_d = int_map_q;
    fp_map_d  = fp_map_q;

    // Apply dispatch writes
    if (disp_valid_i) begin
      for (int slot = 0; slot < Width; slot++) begin
        if (disp_write_i[slot] && disp_class_i[slot] == RegInt && disp_arch_i[slot] != '0) begin
          int_map_d[disp_thread_i][disp_arch_i[slot]] = disp_preg_i[slot];
        end
        if (disp_write_i[slot] && disp_class_i[slot] == RegFp) begin
          fp_map_d[disp_thread_i][disp_arch_i[slot]] = disp_preg_i[slot];
        end
      end
    end

    // Apply walk-back, oldest entry last so that it wins
    if (walk_i.valid) begin
      for (int slot = 0; slot < Width; slot++) begin
        if (walk_i.slot[slot].valid && walk_i.slot[slot].rclass == RegInt &&
            walk_i.slot[slot].arch != '0) begin
          int_map_d[walk_i.thread][walk_i.slot[slot].arch] = walk_i.slot[slot].old_preg;
        end
        if (walk_i.slot[slot].valid && walk_i.slot[slot].rclass == RegFp) begin
          fp_map_d[walk_i.thread][walk_i.slot[slot].arch] = walk_i.slot[slot].old_preg;
        end
      end
    end

    // Restore the whole thread map
    if (restore_valid_i) begin
      for (int arch = 1; arch < NumArchRegs; arch++) begin
        int_map_d[restore_thread_i][arch] = restore_map_i[(arch-1)*PregW+:PregW];
      end
      for (int arch = 0; arch < NumArchRegs; arch++) begin
        fp_map_d[restore_thread_i][arch] = restore_map_i[(NumArchRegs-1+arch)*PregW+:PregW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int arch = 1; arch < NumArchRegs; arch++) begin
          int_map_q[thread][arch] <= int_reset_map(thread, arch);
        end
        for (int arch = 0; arch < NumArchRegs; arch++) begin
          fp_map_q[thread][arch] <= fp_reset_map(thread, arch);
        end
      end
    end else begin
      int_map_q <= int_map_d;
      fp_map_q  <= fp_map_d;
    end
  end

  // Drive the maps, a thread that is not held stays on its reset map
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_map_out
    assign int_map_o[thread][0] = '0;
    if (thread < HeldThreads) begin : gen_held
      assign int_map_o[thread][NumArchRegs-1:1] = int_map_q[thread];
      assign fp_map_o[thread] = fp_map_q[thread];
    end else begin : gen_fixed
      for (genvar arch = 1; arch < NumArchRegs; arch++) begin : gen_int
        assign int_map_o[thread][arch] = int_reset_map(thread, arch);
      end
      for (genvar arch = 0; arch < NumArchRegs; arch++) begin : gen_fp
        assign fp_map_o[thread][arch] = fp_reset_map(thread, arch);
      end
    end
  end

  // Hold one thread at least and no more than the engine has
  if (HeldThreads < 1 || HeldThreads > NumThreads) begin : gen_held_check
    $error("HeldThreads must be from 1 to NumThreads");
  end

  // Assertions
  `YSMT_ASSERT(RestoreNotWithDispatch,
               restore_valid_i && disp_valid_i |-> restore_thread_i != disp_thread_i)
  `YSMT_ASSERT(RestoreNotWithWalk,
               restore_valid_i && walk_i.valid |-> restore_thread_i != walk_i.thread)
  `YSMT_ASSERT(WalkNotWithDispatch, walk_i.valid && disp_valid_i |-> walk_i.thread != disp_thread_i)

endmodule
