// Testbench front end

`include "ysmt_assert.svh"

// Decode helpers take whole instruction words and use only some of their fields
/* verilator lint_off UNUSEDSIGNAL */

module ysmt_tb_frontend
  import ysmt_pkg::*;
#(
    parameter int unsigned RegionWords = 131072,
    parameter int unsigned BufferDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumThreads-1:0] stop_i,

    output logic    [NumThreads-1:0]            fe_valid_o,
    output count_t  [NumThreads-1:0]            fe_count_o,
    output fe_uop_t [NumThreads-1:0][Width-1:0] fe_group_o,

    input count_t    [NumThreads-1:0] fe_accept_i,
    input redirect_t [NumThreads-1:0] redirect_i
);

  localparam int unsigned BlockSlots = 4;
  localparam int unsigned IndexW = $clog2(BufferDepth);

  // Opcodes
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpFp = 7'b1010011;
  localparam logic [6:0] OpMiscMem = 7'b0001111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  localparam cause_t CauseFetchMisaligned = 6'd0;
  localparam cause_t CauseFetchFault = 6'd1;
  localparam cause_t CauseIllegal = 6'd2;
  localparam cause_t CauseBreakpoint = 6'd3;
  localparam cause_t CauseEcallM = 6'd11;

  // Program images and settings
  logic [63:0] memory[NumThreads * RegionWords];
  logic [NumThreads-1:0] active;
  xlen_t start_pc[NumThreads];
  int unsigned mispredict_pct;
  int unsigned gap_pct;
  logic full_groups;
  xlen_t mispredict_pcs[$];
  logic [63:0] seed;

  // Fetch state
  fe_uop_t buffer_q[NumThreads][BufferDepth];
  logic [7:0] block_q[NumThreads][BufferDepth];
  int unsigned head_q[NumThreads];
  int unsigned count_q[NumThreads];
  xlen_t fetch_pc_q[NumThreads];
  logic [7:0] block_id_q[NumThreads];
  logic [NumThreads-1:0] halted_q;
  logic [NumThreads-1:0] stopped_q;
  logic [NumThreads-1:0] gap_q;
  logic [63:0] random_q;

  `include "ysmt_tb_image.svh"

  // Read a comma-separated list of branch pcs to mispredict
  function automatic void parse_pcs(string text);
    string item;
    xlen_t pc;
    item = "";
    for (int position = 0; position <= text.len(); position++) begin
      if (position == text.len() || text[position] == ",") begin
        if (item.len() > 0 && $sscanf(item, "%h", pc) == 1) mispredict_pcs.push_back(pc);
        item = "";
      end else begin
        item = {item, text.substr(position, position)};
      end
    end
  endfunction

  function automatic bit listed_mispredict(xlen_t pc);
    foreach (mispredict_pcs[position]) begin
      if (mispredict_pcs[position] == pc) return 1;
    end
    return 0;
  endfunction

  initial begin
    string text;
    if (!$value$plusargs("mispredict_pct=%d", mispredict_pct)) mispredict_pct = 0;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    full_groups = $test$plusargs("fe_full_groups");
    if ($value$plusargs("mispredict_pc=%s", text)) parse_pcs(text);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (!$value$plusargs($sformatf("start_pc%0d=%%h", thread), start_pc[thread])) begin
        start_pc[thread] = region_base(thread);
      end
    end
    load_images();
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (active[thread]) begin
        $display("[frontend] thread %0d starts at 0x%h", thread, start_pc[thread]);
      end
    end
  end

  // Decode one instruction into a micro-op
  function automatic fe_uop_t decode(xlen_t pc, insn_t insn, int unsigned thread);
    fe_uop_t uop;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic legal;
    xlen_t base;

    opcode = insn[6:0];
    funct3 = insn[14:12];
    funct7 = insn[31:25];
    base = region_base(thread);

    uop = '0;
    uop.pc = pc;
    uop.insn = insn;
    uop.pred_npc = pc + 4;
    uop.uop_class = UopAlu;
    uop.src1 = insn[19:15];
    uop.src2 = insn[24:20];
    uop.dst = insn[11:7];
    legal = 1'b1;

    unique case (opcode)
      OpLui: begin
        uop.dst_class = RegInt;
      end
      OpAuipc: begin
        uop.uop_class = UopBranch;
        uop.dst_class = RegInt;
      end
      OpJal: begin
        uop.uop_class = UopBranch;
        uop.branch = 1'b1;
        uop.dst_class = RegInt;
        uop.pred_npc = pc + {{44{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0};
      end
      OpJalr: begin
        legal = funct3 == 3'd0;
        uop.uop_class = UopBranch;
        uop.branch = 1'b1;
        uop.src1_class = RegInt;
        uop.dst_class = RegInt;
      end
      OpBranch: begin
        legal = funct3 != 3'd2 && funct3 != 3'd3;
        uop.uop_class = UopBranch;
        uop.branch = 1'b1;
        uop.src1_class = RegInt;
        uop.src2_class = RegInt;

        // Predict backward branches taken and forward ones not taken
        if (insn[31]) uop.pred_npc = pc + {{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
      end
      OpLoad: begin
        legal = funct3 != 3'd7;
        uop.uop_class = UopLoad;
        uop.src1_class = RegInt;
        uop.dst_class = RegInt;
      end
      OpStore: begin
        legal = funct3 <= 3'd3;
        uop.uop_class = UopStore;
        uop.src1_class = RegInt;
        uop.src2_class = RegInt;
      end
      OpImm: begin
        if (funct3 == 3'd1) legal = insn[31:26] == 6'd0;
        if (funct3 == 3'd5) legal = insn[31:26] == 6'd0 || insn[31:26] == 6'b010000;
        uop.src1_class = RegInt;
        uop.dst_class  = RegInt;
      end
      OpImm32: begin
        unique case (funct3)
          3'd0: legal = 1'b1;
          3'd1: legal = funct7 == 7'd0;
          3'd5: legal = funct7 == 7'd0 || funct7 == 7'b0100000;
          default: legal = 1'b0;
        endcase
        uop.src1_class = RegInt;
        uop.dst_class  = RegInt;
      end
      OpReg, OpReg32: begin
        uop.src1_class = RegInt;
        uop.src2_class = RegInt;
        uop.dst_class  = RegInt;
        if (funct7 == 7'd1) begin
          uop.uop_class = funct3[2] ? UopDiv : UopMul;
          legal = opcode == OpReg || funct3 == 3'd0 || funct3[2];
        end else if (funct7 == 7'b0100000) begin
          legal = funct3 == 3'd0 || funct3 == 3'd5;
        end else begin
          legal = funct7 == 7'd0 && (opcode == OpReg || funct3 == 3'd0 || funct3 == 3'd1 ||
                                     funct3 == 3'd5);
        end
      end
      OpLoadFp: begin
        legal = funct3 == 3'd3;
        uop.uop_class = UopLoad;
        uop.src1_class = RegInt;
        uop.dst_class = RegFp;
      end
      OpStoreFp: begin
        legal = funct3 == 3'd3;
        uop.uop_class = UopStore;
        uop.src1_class = RegInt;
        uop.src2_class = RegFp;
      end
      OpFp: begin
        uop.uop_class = UopFp;
        if (funct7 == 7'b0010001 && funct3 <= 3'd2) begin
          uop.src1_class = RegFp;
          uop.src2_class = RegFp;
          uop.dst_class  = RegFp;
        end else if (funct7 == 7'b1110001 && funct3 == 3'd0 && insn[24:20] == 5'd0) begin
          uop.src1_class = RegFp;
          uop.dst_class  = RegInt;
        end else if (funct7 == 7'b1111001 && funct3 == 3'd0 && insn[24:20] == 5'd0) begin
          uop.src1_class = RegInt;
          uop.dst_class  = RegFp;
        end else begin
          legal = 1'b0;
        end
      end
      OpMiscMem: begin
        legal = funct3 <= 3'd1;
        uop.uop_class = UopNone;
        uop.serialize = 1'b1;
      end
      OpSystem: begin
        uop.serialize = 1'b1;
        if (funct3 == 3'd0) begin
          unique case (insn)
            32'h0000_0073: begin
              uop.exception = 1'b1;
              uop.cause = CauseEcallM;
            end
            32'h0010_0073: begin
              uop.exception = 1'b1;
              uop.cause = CauseBreakpoint;
            end
            32'h3020_0073: begin
              uop.uop_class = UopBranch;
              uop.branch = 1'b1;
            end
            32'h1050_0073: begin
              uop.uop_class = UopNone;
              uop.wfi = 1'b1;
            end
            default: legal = 1'b0;
          endcase
        end else if (funct3 != 3'd4) begin
          uop.uop_class  = UopBranch;
          uop.src1_class = funct3[2] ? RegNone : RegInt;
          uop.dst_class  = RegInt;
        end else begin
          legal = 1'b0;
        end
      end
      default: legal = 1'b0;
    endcase

    // Faults replace the decoded operation
    if (pc[1:0] != 2'd0) begin
      legal = 1'b0;
      uop.cause = CauseFetchMisaligned;
    end else if (pc < base || pc >= base + xlen_t'(RegionBytes)) begin
      legal = 1'b0;
      uop.cause = CauseFetchFault;
    end else if (!legal) begin
      uop.cause = CauseIllegal;
    end
    if (!legal) begin
      uop.exception = 1'b1;
      uop.uop_class = UopNone;
      uop.branch = 1'b0;
      uop.serialize = 1'b0;
      uop.wfi = 1'b0;
      uop.pred_npc = pc + 4;
    end
    if (uop.exception) begin
      uop.src1_class = RegNone;
      uop.src2_class = RegNone;
      uop.dst_class  = RegNone;
    end
    if (uop.src1_class == RegNone) uop.src1 = '0;
    if (uop.src2_class == RegNone) uop.src2 = '0;
    if (uop.dst_class == RegNone) uop.dst = '0;
    return uop;
  endfunction

  // Choose a next pc that cannot be the resolved one
  function automatic xlen_t wrong_target(xlen_t pc, insn_t insn, xlen_t pred_npc);
    xlen_t taken;
    unique case (insn[6:0])
      OpBranch: begin
        taken = pc + {{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
        return (taken == pc + 8) ? pc + 12 : pc + 8;
      end
      OpJal:   return (pred_npc == pc + 4) ? pc + 8 : pc + 4;
      default: return pc + 2;
    endcase
  endfunction

  function automatic insn_t fetch_word(xlen_t pc, int unsigned thread);
    xlen_t offset;
    logic [63:0] word;
    offset = pc - region_base(thread);
    if (pc < region_base(thread) || offset >= xlen_t'(RegionBytes)) return '0;
    word = memory[thread*RegionWords+int'(offset[63:3])];
    return pc[2] ? word[63:32] : word[31:0];
  endfunction

  // Present the rest of the oldest fetch block, or with +fe_full_groups up to
  // four micro-ops across blocks
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      int unsigned presented;
      presented = 0;
      for (int unsigned slot = 0; slot < Width; slot++) begin
        logic [IndexW-1:0] index;
        index = IndexW'((head_q[thread] + slot) % BufferDepth);
        fe_group_o[thread][slot] = buffer_q[thread][index];
        if (slot < count_q[thread] && presented == slot &&
            (full_groups || block_q[thread][index] == block_q[thread][head_q[thread]])) begin
          presented = slot + 1;
        end
      end
      fe_count_o[thread] = count_t'(presented);
      fe_valid_o[thread] = rst_ni && active[thread] && presented != 0 && !gap_q[thread] &&
          !stop_i[thread] && !stopped_q[thread];
    end
  end

  // Take, redirect and fetch. Reset fetches too, so a group is ready in the
  // first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [63:0] random;
    random = rst_ni ? random_q : seed ^ 64'h9e37_79b9_7f4a_7c15;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      int unsigned head;
      int unsigned count;
      xlen_t pc;
      logic halted;
      logic stopped;
      logic [7:0] block_id;

      head = head_q[thread];
      count = count_q[thread];
      pc = fetch_pc_q[thread];
      halted = halted_q[thread];
      stopped = stopped_q[thread];
      block_id = block_id_q[thread];

      // Take accepted micro-ops, or follow a redirect
      if (!rst_ni) begin
        head = 0;
        count = 0;
        pc = start_pc[thread];
        halted = 1'b0;
        stopped = 1'b0;
        block_id = '0;
      end else if (redirect_i[thread].valid) begin
        head = 0;
        count = 0;
        pc = redirect_i[thread].pc;
        halted = 1'b0;
        stopped = redirect_i[thread].kind == RedirectStop;
      end else if (fe_valid_o[thread]) begin
        head  = (head + int'(fe_accept_i[thread])) % BufferDepth;
        count = count - int'(fe_accept_i[thread]);
      end

      // Fetch one block
      if (active[thread] && !halted && !stopped && count + BlockSlots <= BufferDepth) begin
        block_id = block_id + 1;
        for (int unsigned slot = 32'(pc[3:2]); slot < BlockSlots; slot++) begin
          fe_uop_t uop;
          logic [IndexW-1:0] tail;
          uop = decode(pc, fetch_word(pc, thread), thread);
          random = next_random(random);
          if (uop.branch && (listed_mispredict(uop.pc) ||
                             random % 100 < 64'(mispredict_pct))) begin
            uop.pred_npc = wrong_target(uop.pc, uop.insn, uop.pred_npc);
          end
          tail = IndexW'((head + count) % BufferDepth);
          buffer_q[thread][tail] <= uop;
          block_q[thread][tail]  <= block_id;
          count++;
          pc = uop.pred_npc;
          if (uop.exception) begin
            halted = 1'b1;
            break;
          end
          if (uop.pred_npc != uop.pc + 4) break;
        end
      end

      random = next_random(random);
      gap_q[thread] <= rst_ni && random % 100 < 64'(gap_pct);
      head_q[thread] <= head;
      count_q[thread] <= count;
      fetch_pc_q[thread] <= pc;
      halted_q[thread] <= halted;
      stopped_q[thread] <= stopped;
      block_id_q[thread] <= block_id;
    end
    random_q <= random;
  end

  // Channel rules
  for (genvar thread = 0; thread < NumThreads; thread++) begin : gen_checks
    `YSMT_ASSERT(AcceptWithinGroup,
                 fe_accept_i[thread] <= (fe_valid_o[thread] ? fe_count_o[thread] : count_t'(0)))
    `YSMT_ASSERT(NoAcceptOnRedirect,
                 !redirect_i[thread].valid || fe_accept_i[thread] == count_t'(0))
    `YSMT_ASSERT(
        GroupSize,
        !fe_valid_o[thread] || (fe_count_o[thread] >= 1 && fe_count_o[thread] <= count_t'(Width)))
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
