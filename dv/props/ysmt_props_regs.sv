// Physical register partition check

module ysmt_props_regs
  import ysmt_pkg::*;
#(
    parameter reg_class_e RegClass = RegInt,
    parameter int unsigned NumPregs = NumIntPregs,
    parameter int unsigned CheckedRows = RobRows,
    localparam int unsigned SnapshotW = (2 * NumArchRegs - 1) * PregW,
    localparam int unsigned RowSeqW = SeqW - RobBankW
) (
    input logic clk_i,
    input logic rst_ni,

    // Free list
    input logic [NumPregs-1:0] free_i,

    // Maps and the snapshot being written back
    input preg_t [NumThreads-1:0][NumArchRegs-1:0] map_i,
    input logic                                    restore_valid_i,
    input thread_t                                 restore_thread_i,
    input logic    [               SnapshotW-1:0]  restore_map_i,

    // Group in R2
    input logic                   r2_valid_i,
    input logic       [Width-1:0] r2_slot_valid_i,
    input reg_class_e [Width-1:0] r2_class_i,
    input preg_t      [Width-1:0] r2_dst_i,

    // Reorder buffer entries and windows
    input logic       [   RobRows-1:0]              owner_valid_i,
    input thread_t    [   RobRows-1:0]              owner_thread_i,
    input logic       [   RobRows-1:0][RowSeqW-1:0] owner_row_seq_i,
    input reg_class_e [RobEntries-1:0]              dst_class_i,
    input preg_t      [RobEntries-1:0]              dst_old_i,
    input seq_t       [NumThreads-1:0]              head_i,
    input seq_t       [NumThreads-1:0]              tail_i,
    input logic       [NumThreads-1:0]              walk_pending_i,
    input seq_t       [NumThreads-1:0]              walk_ptr_i,

    // Releases on their way to the free list
    input preg_release_t [Width-1:0] commit_release_i,
    input walk_t                     walk_i
);

  // Pick the map entries of this class
  localparam int unsigned FirstArch = (RegClass == RegInt) ? 1 : 0;

  function automatic preg_t restored_entry(logic [SnapshotW-1:0] snapshot, int unsigned arch);
    if (RegClass == RegInt) begin
      return snapshot[(arch-1)*PregW+:PregW];
    end
    return snapshot[(NumArchRegs-1+arch)*PregW+:PregW];
  endfunction

  localparam int unsigned CheckedEntries = CheckedRows * RobBanks;

  // Decide which entries still hold their old register
  logic [CheckedEntries-1:0] entry_live;

  always_comb begin
    for (int entry = 0; entry < CheckedEntries; entry++) begin
      int unsigned row;
      thread_t thread;
      seq_t entry_seq;
      seq_t limit;
      row = entry / RobBanks;
      thread = owner_thread_i[row];
      entry_seq = {owner_row_seq_i[row], RobBankW'(entry % RobBanks)};
      limit = walk_pending_i[thread] ? walk_ptr_i[thread] : tail_i[thread];
      entry_live[entry] = owner_valid_i[row] && dst_class_i[entry] == RegClass &&
          seq_t'(entry_seq - head_i[thread]) < seq_t'(limit - head_i[thread]);
    end
  end

  // Count the places of every register, saturating at two
  logic [NumPregs-1:0] lost;
  logic [NumPregs-1:0] duplicated;

`ifdef YSMT_FORMAL
  // Compare every register with every place, which suits the solver
  for (genvar preg = 0; preg < NumPregs; preg++) begin : gen_preg
    logic [1:0] places;

    always_comb begin
      places = '0;

      // Register 0 of the integer class is pinned to x0
      if (free_i[preg] || (RegClass == RegInt && preg == 0)) begin
        places = 2'd1;
      end

      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int arch = FirstArch; arch < NumArchRegs; arch++) begin
          preg_t mapped;
          mapped = map_i[thread][arch];
          if (restore_valid_i && restore_thread_i == thread_t'(thread)) begin
            mapped = restored_entry(restore_map_i, arch);
          end
          if (mapped == PregW'(preg)) begin
            places = (places == 2'd0) ? 2'd1 : 2'd2;
          end
        end
      end

      for (int entry = 0; entry < CheckedEntries; entry++) begin
        if (entry_live[entry] && dst_old_i[entry] == PregW'(preg)) begin
          places = (places == 2'd0) ? 2'd1 : 2'd2;
        end
      end

      for (int slot = 0; slot < Width; slot++) begin
        if (r2_valid_i && r2_slot_valid_i[slot] && r2_class_i[slot] == RegClass &&
            r2_dst_i[slot] == PregW'(preg)) begin
          places = (places == 2'd0) ? 2'd1 : 2'd2;
        end
        if (commit_release_i[slot].valid && commit_release_i[slot].rclass == RegClass &&
            commit_release_i[slot].preg == PregW'(preg)) begin
          places = (places == 2'd0) ? 2'd1 : 2'd2;
        end
        if (walk_i.valid && walk_i.slot[slot].valid && walk_i.slot[slot].rclass == RegClass &&
            walk_i.slot[slot].old_preg == PregW'(preg)) begin
          places = (places == 2'd0) ? 2'd1 : 2'd2;
        end
      end
    end

    assign lost[preg] = places == 2'd0;
    assign duplicated[preg] = places == 2'd2;
  end

`else
  // Add every place to the count of its register, which suits simulation
  logic [NumPregs-1:0][1:0] places;

  function automatic logic [1:0] add_place(logic [1:0] count);
    return (count == 2'd0) ? 2'd1 : 2'd2;
  endfunction

  always_comb begin
    places = '0;
    for (int preg = 0; preg < NumPregs; preg++) begin
      if (free_i[preg]) begin
        places[preg] = 2'd1;
      end
    end
    if (RegClass == RegInt) begin
      places[0] = add_place(places[0]);
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int arch = FirstArch; arch < NumArchRegs; arch++) begin
        preg_t mapped;
        mapped = map_i[thread][arch];
        if (restore_valid_i && restore_thread_i == thread_t'(thread)) begin
          mapped = restored_entry(restore_map_i, arch);
        end
        if (32'(mapped) < NumPregs) begin
          places[mapped] = add_place(places[mapped]);
        end
      end
    end
    for (int entry = 0; entry < CheckedEntries; entry++) begin
      if (entry_live[entry] && 32'(dst_old_i[entry]) < NumPregs) begin
        places[dst_old_i[entry]] = add_place(places[dst_old_i[entry]]);
      end
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (r2_valid_i && r2_slot_valid_i[slot] && r2_class_i[slot] == RegClass &&
          32'(r2_dst_i[slot]) < NumPregs) begin
        places[r2_dst_i[slot]] = add_place(places[r2_dst_i[slot]]);
      end
      if (commit_release_i[slot].valid && commit_release_i[slot].rclass == RegClass &&
          32'(commit_release_i[slot].preg) < NumPregs) begin
        places[commit_release_i[slot].preg] = add_place(places[commit_release_i[slot].preg]);
      end
      if (walk_i.valid && walk_i.slot[slot].valid && walk_i.slot[slot].rclass == RegClass &&
          32'(walk_i.slot[slot].old_preg) < NumPregs) begin
        places[walk_i.slot[slot].old_preg] = add_place(places[walk_i.slot[slot].old_preg]);
      end
    end
    for (int preg = 0; preg < NumPregs; preg++) begin
      lost[preg] = places[preg] == 2'd0;
      duplicated[preg] = places[preg] == 2'd2;
    end
  end
`endif

  // A bounded run may leave out rows that it can never reach
  logic rows_unreached;

  always_comb begin
    rows_unreached = 1'b1;
    for (int row = CheckedRows; row < RobRows; row++) begin
      if (owner_valid_i[row]) begin
        rows_unreached = 1'b0;
      end
    end
  end

  // Check every register of the class
`ifdef YSMT_FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (lost == '0 && duplicated == '0 && rows_unreached);
    end
  end
`else
  RegisterPartition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lost == '0 && duplicated == '0 && rows_unreached)
  else $error("[%0t] register partition of class %0d: lost %h, duplicated %h", $time, RegClass,
              lost, duplicated);
`endif

endmodule
