// Retire port

`include "ysmt_assert.svh"

module ysmt_retire
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit record
    input logic                   rec_valid_i,
    input thread_t                rec_thread_i,
    input logic       [Width-1:0] rec_slot_valid_i,
    input rob_idx_t   [Width-1:0] rec_rob_idx_i,
    input reg_class_e [Width-1:0] rec_dst_class_i,
    input areg_t      [Width-1:0] rec_dst_arch_i,
    input preg_t      [Width-1:0] rec_dst_i,
    input logic       [Width-1:0] rec_store_i,
    input logic       [Width-1:0] rec_mispredict_i,
    input xlen_t                  rec_target_i,
    input logic                   rec_trap_i,
    input logic                   rec_intr_i,
    input logic                   rec_refetch_i,
    input logic                   rec_kill_i,
    input logic                   rec_head_valid_i,
    input cause_t                 rec_cause_i,
    input seq_t                   rec_seq_i,
    input sq_idx_t                rec_sq_idx_i,

    // Head event handed to recovery
    output logic    take_valid_o,
    output thread_t take_thread_o,
    output logic    take_refetch_o,
    output logic    take_kill_o,
    output seq_t    take_seq_o,
    output sq_idx_t take_sq_idx_o,

    // Trace fields
    output logic                    trace_read_o,
    output rob_row_t [RobBanks-1:0] trace_row_o,
    input  xlen_t    [RobBanks-1:0] trace_pc_i,
    input  insn_t    [RobBanks-1:0] trace_insn_i,
    input  xlen_t    [RobBanks-1:0] trace_pred_npc_i,
    output xlen_t                   trace_head_pc_o,

    input xlen_t [NumThreads-1:0] trap_vector_i,

    // Retire port and register-file reads
    output retire_t  [NumRetireSlots-1:0] retire_o,
    output rf_read_t [NumRetireSlots-1:0] rf_read_o,
    input  xlen_t    [NumRetireSlots-1:0] rf_read_data_i
);

  typedef logic [RobBankW-1:0] bank_t;

  // Register read stage, one cycle after commit
  logic read_valid_q;
  thread_t read_thread_q;
  logic [Width-1:0] read_slot_valid_q;
  rob_idx_t [Width-1:0] read_rob_idx_q;
  reg_class_e [Width-1:0] read_dst_class_q;
  areg_t [Width-1:0] read_dst_arch_q;
  preg_t [Width-1:0] read_dst_q;
  logic [Width-1:0] read_store_q;
  logic [Width-1:0] read_mispredict_q;
  xlen_t read_target_q;
  logic read_trap_q;
  logic read_intr_q;
  logic read_refetch_q;
  logic read_kill_q;
  logic read_head_valid_q;
  cause_t read_cause_q;
  seq_t read_seq_q;
  sq_idx_t read_sq_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_thread_q <= '0;
      read_slot_valid_q <= '0;
      read_rob_idx_q <= '0;
      read_dst_class_q <= '{default: RegNone};
      read_dst_arch_q <= '0;
      read_dst_q <= '0;
      read_store_q <= '0;
      read_mispredict_q <= '0;
      read_target_q <= '0;
      read_trap_q <= 1'b0;
      read_intr_q <= 1'b0;
      read_refetch_q <= 1'b0;
      read_kill_q <= 1'b0;
      read_head_valid_q <= 1'b0;
      read_cause_q <= '0;
      read_seq_q <= '0;
      read_sq_idx_q <= '0;
    end else begin
      read_valid_q <= rec_valid_i;
      read_thread_q <= rec_thread_i;
      read_slot_valid_q <= rec_slot_valid_i;
      read_rob_idx_q <= rec_rob_idx_i;
      read_dst_class_q <= rec_dst_class_i;
      read_dst_arch_q <= rec_dst_arch_i;
      read_dst_q <= rec_dst_i;
      read_store_q <= rec_store_i;
      read_mispredict_q <= rec_mispredict_i;
      read_target_q <= rec_target_i;
      read_trap_q <= rec_trap_i || rec_intr_i;
      read_intr_q <= rec_intr_i;
      read_refetch_q <= rec_refetch_i;
      read_kill_q <= rec_kill_i;
      read_head_valid_q <= rec_head_valid_i;
      read_cause_q <= rec_cause_i;
      read_seq_q <= rec_seq_i;
      read_sq_idx_q <= rec_sq_idx_i;
    end
  end

  // Read destination values
  always_comb begin
    for (int slot = 0; slot < NumRetireSlots; slot++) begin
      rf_read_o[slot].valid = read_valid_q && read_slot_valid_q[slot] &&
          read_dst_class_q[slot] != RegNone;
      rf_read_o[slot].rclass = read_dst_class_q[slot];
      rf_read_o[slot].preg = read_dst_q[slot];
    end
  end

  // Read trace fields, slot 0 sits in the bank of the head
  bank_t read_base;

  assign read_base = read_rob_idx_q[0][RobBankW-1:0];
  assign trace_read_o = read_valid_q &&
      (read_slot_valid_q != '0 || ((read_trap_q || read_refetch_q) && read_head_valid_q));

  always_comb begin
    for (int bank = 0; bank < RobBanks; bank++) begin
      bank_t slot;
      slot = bank_t'(bank) - read_base;
      trace_row_o[bank] = read_rob_idx_q[slot][RobIdxW-1:RobBankW];
    end
  end

  // Hand head events to recovery
  assign take_valid_o = read_valid_q && (read_trap_q || read_refetch_q || read_kill_q);
  assign take_thread_o = read_thread_q;
  assign take_refetch_o = read_refetch_q;
  assign take_kill_o = read_kill_q;
  assign take_seq_o = read_seq_q;
  assign take_sq_idx_o = read_sq_idx_q;

  // Retire stage
  logic [NumRetireSlots-1:0] retire_valid_q;
  thread_t retire_thread_q;
  logic retire_trap_q;
  logic retire_intr_q;
  cause_t retire_cause_q;
  reg_class_e [NumRetireSlots-1:0] retire_rd_class_q;
  areg_t [NumRetireSlots-1:0] retire_rd_q;
  xlen_t [NumRetireSlots-1:0] retire_wdata_q;
  logic [NumRetireSlots-1:0] retire_store_q;
  logic [NumRetireSlots-1:0] retire_npc_override_q;
  xlen_t retire_npc_q;
  bank_t retire_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= '0;
      retire_thread_q <= '0;
      retire_trap_q <= 1'b0;
      retire_intr_q <= 1'b0;
      retire_cause_q <= '0;
      retire_rd_class_q <= '{default: RegNone};
      retire_rd_q <= '0;
      retire_wdata_q <= '0;
      retire_store_q <= '0;
      retire_npc_override_q <= '0;
      retire_npc_q <= '0;
      retire_base_q <= '0;
    end else begin
      retire_thread_q <= read_thread_q;
      retire_trap_q <= read_valid_q && read_trap_q;
      retire_intr_q <= read_valid_q && read_intr_q;
      retire_cause_q <= read_trap_q ? read_cause_q : '0;
      retire_base_q <= read_base;
      retire_npc_q <= read_trap_q ? trap_vector_i[read_thread_q] : read_target_q;
      for (int slot = 0; slot < NumRetireSlots; slot++) begin
        retire_valid_q[slot] <= read_valid_q &&
            (read_slot_valid_q[slot] || (slot == 0 && read_trap_q && read_head_valid_q));
        retire_rd_class_q[slot] <= rf_read_o[slot].valid ? read_dst_class_q[slot] : RegNone;
        retire_rd_q[slot] <= rf_read_o[slot].valid ? read_dst_arch_q[slot] : '0;
        retire_wdata_q[slot] <= rf_read_o[slot].valid ? rf_read_data_i[slot] : '0;
        retire_store_q[slot] <= read_slot_valid_q[slot] && read_store_q[slot];
        retire_npc_override_q[slot] <= read_mispredict_q[slot] || (slot == 0 && read_trap_q);
      end
    end
  end

  // Rotate trace fields into slot order
  always_comb begin
    for (int slot = 0; slot < NumRetireSlots; slot++) begin
      bank_t bank;
      bank = retire_base_q + bank_t'(slot);
      retire_o[slot].valid = retire_valid_q[slot];
      retire_o[slot].thread = retire_thread_q;
      retire_o[slot].trap = slot == 0 && retire_trap_q;
      retire_o[slot].intr = slot == 0 && retire_intr_q;
      retire_o[slot].cause = (slot == 0) ? retire_cause_q : '0;
      retire_o[slot].insn = trace_insn_i[bank];
      retire_o[slot].pc = trace_pc_i[bank];
      retire_o[slot].npc = retire_npc_override_q[slot] ? retire_npc_q : trace_pred_npc_i[bank];
      retire_o[slot].rd_class = retire_rd_class_q[slot];
      retire_o[slot].rd = retire_rd_q[slot];
      retire_o[slot].rd_wdata = retire_wdata_q[slot];
      retire_o[slot].store = retire_store_q[slot];
    end
  end

  assign trace_head_pc_o = trace_pc_i[retire_base_q];

  `YSMT_ASSERT(TrapRetiresAlone, retire_trap_q |-> retire_valid_q == NumRetireSlots'(1))
  `YSMT_ASSERT(TrapWritesNothing, retire_trap_q |-> retire_rd_class_q[0] == RegNone)
  `YSMT_ASSERT(RetirePacked, ((retire_valid_q + NumRetireSlots'(1)) & retire_valid_q) == '0)
  `YSMT_ASSERT(EventCommitsNothing, take_valid_o |-> read_slot_valid_q == '0)
  `YSMT_ASSERT(NoRetireInReset, !rst_ni |-> retire_valid_q == '0 && !read_valid_q, clk_i, 1'b1)

endmodule
