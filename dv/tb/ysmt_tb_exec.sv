// Testbench register file and execution units

`include "ysmt_assert.svh"

// Execution helpers take whole instruction words and use only some of their fields
/* verilator lint_off UNUSEDSIGNAL */

module ysmt_tb_exec
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  issue_t [NumIssuePorts-1:0] issue_i,
    input  flush_t [   NumThreads-1:0] flush_i,
    output cpl_t   [  NumCplPorts-1:0] cpl_o,
    output logic   [   NumThreads-1:0] div_idle_o,

    input  retire_t  [NumRetireSlots-1:0] retire_i,
    input  rf_read_t [NumRetireSlots-1:0] rf_read_i,
    output xlen_t    [NumRetireSlots-1:0] rf_read_data_o,
    output xlen_t    [    NumThreads-1:0] trap_vector_o,

    input  rf_read_t [2:0] lsu_read_i,
    output xlen_t    [2:0] lsu_read_data_o,
    input  rf_read_t [1:0] lsu_write_i,
    input  xlen_t    [1:0] lsu_write_data_i
);

  localparam int unsigned MulStages = 2;

  // Opcodes
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpSystem = 7'b1110011;
  localparam insn_t InsnMret = 32'h3020_0073;

  localparam cause_t CauseFetchMisaligned = 6'd0;
  localparam cause_t CauseIllegal = 6'd2;

  // Machine CSRs
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMie = 12'h304;
  localparam logic [11:0] CsrMtvec = 12'h305;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrMepc = 12'h341;
  localparam logic [11:0] CsrMcause = 12'h342;
  localparam logic [11:0] CsrMtval = 12'h343;
  localparam logic [11:0] CsrMhartid = 12'hf14;

  // Writable mstatus fields and the fixed XLEN fields, as Spike reports them
  localparam xlen_t MstatusWritable = 64'h0000_0000_007e_79aa;
  localparam xlen_t MstatusFixed = 64'h0000_000a_0000_0000;
  localparam xlen_t MstatusFs = 64'h0000_0000_0000_6000;
  localparam xlen_t MieWritable = 64'h0000_0000_0000_0aaa;
  localparam xlen_t MstatusMie = 64'h0000_0000_0000_0008;
  localparam xlen_t MstatusMpie = 64'h0000_0000_0000_0080;
  localparam xlen_t MstatusMpp = 64'h0000_0000_0000_1800;

  typedef struct packed {
    xlen_t mstatus;
    xlen_t mie;
    xlen_t mtvec;
    xlen_t mscratch;
    xlen_t mepc;
    xlen_t mcause;
    xlen_t mtval;
  } csr_file_t;

  typedef struct packed {
    logic       valid;
    issue_uop_t uop;
    xlen_t      result;
  } stage_t;

  typedef struct packed {
    logic       busy;
    issue_uop_t uop;
    xlen_t      result;
    int         remaining;
  } divider_t;

  // Register file
  xlen_t int_regs_q[NumIntPregs];
  xlen_t fp_regs_q[NumFpPregs];

  // Pipelines and state
  cpl_t [NumCplPorts-1:0] cpl_q;
  stage_t fp_stage_q;
  stage_t mul_stage_q[MulStages];
  divider_t divider_q[NumThreads];
  logic div_cpl_valid_q;
  thread_t div_cpl_thread_q;
  thread_t div_pointer_q;
  csr_file_t csr_q[NumThreads];
  logic [63:0] random_q;

  int div_latency;
  int div_latency_max;
  logic [63:0] seed;
  bit cpl_in_flush;

  // Conditional branches whose completion is held back
  typedef struct {
    cpl_t   cpl;
    longint due;
  } late_cpl_t;

  logic [NumThreads-1:0] late_branch_mask;
  int unsigned late_branch_delay;
  late_cpl_t late_cpls[$];
  longint exec_cycle;

  initial begin
    if (!$value$plusargs("div_latency=%d", div_latency)) div_latency = 12;
    if (!$value$plusargs("div_latency_max=%d", div_latency_max)) div_latency_max = div_latency;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cpl_in_flush = $test$plusargs("cpl_in_flush");
    if (!$value$plusargs("late_branch_mask=%h", late_branch_mask)) late_branch_mask = '0;
    if (!$value$plusargs("late_branch_delay=%d", late_branch_delay)) late_branch_delay = 1;
    if (late_branch_delay < 1) late_branch_delay = 1;
    if (div_latency < 1) div_latency = 1;
    if (div_latency_max < div_latency) div_latency_max = div_latency;
  end

  function automatic logic [63:0] next_random(logic [63:0] state);
    logic [63:0] value;
    value = state;
    value ^= value << 13;
    value ^= value >> 7;
    value ^= value << 17;
    return value;
  endfunction

  function automatic xlen_t read_reg(reg_class_e rclass, preg_t preg);
    unique case (rclass)
      RegInt:  return (preg == '0) ? '0 : int_regs_q[preg];
      RegFp:   return fp_regs_q[preg];
      default: return '0;
    endcase
  endfunction

  function automatic logic killed(flush_t flush, seq_t seq);
    return seq_killed(flush, seq);
  endfunction

  // Immediates
  function automatic xlen_t imm_i(insn_t insn);
    return {{52{insn[31]}}, insn[31:20]};
  endfunction

  function automatic xlen_t imm_u(insn_t insn);
    return {{32{insn[31]}}, insn[31:12], 12'd0};
  endfunction

  function automatic xlen_t imm_b(insn_t insn);
    return {{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
  endfunction

  function automatic xlen_t imm_j(insn_t insn);
    return {{44{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0};
  endfunction

  function automatic xlen_t sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  // Integer ALU
  function automatic xlen_t alu_result(insn_t insn, xlen_t a, xlen_t b);
    logic [2:0] funct3;
    logic alternate;
    xlen_t operand;
    logic [5:0] shift;
    funct3 = insn[14:12];
    alternate = insn[30];
    unique case (insn[6:0])
      OpLui:   return imm_u(insn);
      OpImm, OpReg: begin
        operand = (insn[6:0] == OpImm) ? imm_i(insn) : b;
        shift   = operand[5:0];
        unique case (funct3)
          3'd0: return (insn[6:0] == OpReg && alternate) ? a - operand : a + operand;
          3'd1: return a << shift;
          3'd2: return {63'd0, $signed(a) < $signed(operand)};
          3'd3: return {63'd0, a < operand};
          3'd4: return a ^ operand;
          3'd5: return alternate ? xlen_t'($signed(a) >>> shift) : a >> shift;
          3'd6: return a | operand;
          default: return a & operand;
        endcase
      end
      OpImm32, OpReg32: begin
        operand = (insn[6:0] == OpImm32) ? imm_i(insn) : b;
        shift   = {1'b0, operand[4:0]};
        unique case (funct3)
          3'd0:
          return sext32(
              (insn[6:0] == OpReg32 && alternate) ? a[31:0] - operand[31:0] :
                              a[31:0] + operand[31:0]
          );
          3'd1: return sext32(a[31:0] << shift);
          3'd5:
          return alternate ? sext32(32'($signed(a[31:0]) >>> shift)) : sext32(a[31:0] >> shift);
          default: return '0;
        endcase
      end
      default: return '0;
    endcase
  endfunction

  // Multiplier
  function automatic xlen_t mul_result(insn_t insn, xlen_t a, xlen_t b);
    logic signed [127:0] product;
    unique case (insn[14:12])
      3'd1: product = $signed({{64{a[63]}}, a}) * $signed({{64{b[63]}}, b});
      3'd2: product = $signed({{64{a[63]}}, a}) * $signed({64'd0, b});
      3'd3: product = $signed({64'd0, a}) * $signed({64'd0, b});
      default: product = $signed({64'd0, a * b});
    endcase
    if (insn[6:0] == OpReg32) return sext32(product[31:0]);
    return (insn[14:12] == 3'd0) ? product[63:0] : product[127:64];
  endfunction

  // Divider, with the RISC-V results for a zero divisor and for overflow
  function automatic xlen_t div_result(insn_t insn, xlen_t a, xlen_t b);
    logic is_signed;
    logic is_remainder;
    is_signed = !insn[12];
    is_remainder = insn[13];
    if (insn[6:0] == OpReg32) begin
      logic [31:0] dividend;
      logic [31:0] divisor;
      logic [31:0] value;
      dividend = a[31:0];
      divisor  = b[31:0];
      if (divisor == '0) begin
        value = is_remainder ? dividend : '1;
      end else if (is_signed && dividend == 32'h8000_0000 && divisor == '1) begin
        value = is_remainder ? '0 : dividend;
      end else if (is_signed) begin
        value = is_remainder ? 32'($signed(dividend) % $signed(divisor)) :
            32'($signed(dividend) / $signed(divisor));
      end else begin
        value = is_remainder ? dividend % divisor : dividend / divisor;
      end
      return sext32(value);
    end
    if (b == '0) return is_remainder ? a : '1;
    if (is_signed && a == 64'h8000_0000_0000_0000 && b == '1) return is_remainder ? '0 : a;
    if (is_signed)
      return is_remainder ? xlen_t'($signed(a) % $signed(b)) : xlen_t'($signed(a) / $signed(b));
    return is_remainder ? a % b : a / b;
  endfunction

  // FP moves and sign injection
  function automatic xlen_t fp_result(insn_t insn, xlen_t a, xlen_t b);
    if (insn[31:25] != 7'b0010001) return a;
    unique case (insn[14:12])
      3'd0: return {b[63], a[62:0]};
      3'd1: return {!b[63], a[62:0]};
      default: return {a[63] ^ b[63], a[62:0]};
    endcase
  endfunction

  function automatic logic branch_taken(insn_t insn, xlen_t a, xlen_t b);
    unique case (insn[14:12])
      3'd0: return a == b;
      3'd1: return a != b;
      3'd4: return $signed(a) < $signed(b);
      3'd5: return $signed(a) >= $signed(b);
      3'd6: return a < b;
      default: return a >= b;
    endcase
  endfunction

  function automatic xlen_t mstatus_view(xlen_t mstatus);
    return {mstatus[13+:2] == 2'b11, mstatus[62:0]};
  endfunction

  function automatic logic csr_known(logic [11:0] address);
    return address == CsrMstatus || address == CsrMie || address == CsrMtvec || address == CsrMscratch ||
        address == CsrMepc || address == CsrMcause || address == CsrMtval || address == CsrMhartid;
  endfunction

  function automatic xlen_t csr_read(csr_file_t csr, logic [11:0] address);
    unique case (address)
      CsrMstatus: return mstatus_view(csr.mstatus);
      CsrMie: return csr.mie;
      CsrMtvec: return csr.mtvec;
      CsrMscratch: return csr.mscratch;
      CsrMepc: return csr.mepc;
      CsrMcause: return csr.mcause;
      CsrMtval: return csr.mtval;
      default: return '0;
    endcase
  endfunction

  function automatic csr_file_t csr_write(csr_file_t csr, logic [11:0] address, xlen_t value);
    csr_file_t next;
    next = csr;
    unique case (address)
      CsrMstatus: next.mstatus = MstatusFixed | (value & MstatusWritable);
      CsrMie: next.mie = value & MieWritable;
      CsrMtvec: next.mtvec = {value[63:2], 1'b0, value[0]};
      CsrMscratch: next.mscratch = value;
      CsrMepc: next.mepc = {value[63:2], 2'b00};
      CsrMcause: next.mcause = value;
      CsrMtval: next.mtval = value;
      default: ;
    endcase
    return next;
  endfunction

  // Register-file reads for retire and the LSU
  always_comb begin
    for (int unsigned slot = 0; slot < NumRetireSlots; slot++) begin
      rf_read_data_o[slot] = rf_read_i[slot].valid ?
          read_reg(rf_read_i[slot].rclass, rf_read_i[slot].preg) : '0;
    end
    for (int unsigned port = 0; port < 3; port++) begin
      lsu_read_data_o[port] = lsu_read_i[port].valid ?
          read_reg(lsu_read_i[port].rclass, lsu_read_i[port].preg) : '0;
    end
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      trap_vector_o[thread] = {csr_q[thread].mtvec[63:2], 2'b00};
      div_idle_o[thread] = !divider_q[thread].busy;
    end
  end

  // Completions, without those of micro-ops killed this cycle
  // With +cpl_in_flush the registered completions of micro-ops killed in F are still
  // presented, which the interface allows in F, so that the engine must ignore them.
  always_comb begin
    for (int unsigned port = 0; port < NumCplPorts; port++) begin
      cpl_o[port] = cpl_q[port];
      if (cpl_q[port].valid && killed(flush_i[cpl_q[port].thread], cpl_q[port].seq) &&
          !cpl_in_flush) begin
        cpl_o[port] = '0;
      end
    end
    cpl_o[PortFp] = '0;
    if (fp_stage_q.valid && !killed(flush_i[fp_stage_q.uop.thread], fp_stage_q.uop.seq)) begin
      cpl_o[PortFp].valid = 1'b1;
      cpl_o[PortFp].thread = fp_stage_q.uop.thread;
      cpl_o[PortFp].seq = fp_stage_q.uop.seq;
      cpl_o[PortFp].rob_idx = fp_stage_q.uop.rob_idx;
    end
    cpl_o[PortMdu] = '0;
    if (mul_stage_q[MulStages-1].valid && !killed(
            flush_i[mul_stage_q[MulStages-1].uop.thread], mul_stage_q[MulStages-1].uop.seq
        )) begin
      cpl_o[PortMdu].valid = 1'b1;
      cpl_o[PortMdu].thread = mul_stage_q[MulStages-1].uop.thread;
      cpl_o[PortMdu].seq = mul_stage_q[MulStages-1].uop.seq;
      cpl_o[PortMdu].rob_idx = mul_stage_q[MulStages-1].uop.rob_idx;
    end
    cpl_o[CplDiv] = '0;
    if (div_cpl_valid_q && !killed(
            flush_i[div_cpl_thread_q], divider_q[div_cpl_thread_q].uop.seq
        )) begin
      cpl_o[CplDiv].valid = 1'b1;
      cpl_o[CplDiv].thread = divider_q[div_cpl_thread_q].uop.thread;
      cpl_o[CplDiv].seq = divider_q[div_cpl_thread_q].uop.seq;
      cpl_o[CplDiv].rob_idx = divider_q[div_cpl_thread_q].uop.rob_idx;
      cpl_o[CplDiv].dst_class = divider_q[div_cpl_thread_q].uop.dst_class;
      cpl_o[CplDiv].dst = divider_q[div_cpl_thread_q].uop.dst;
    end
    cpl_o[PortLoad]  = '0;
    cpl_o[PortStore] = '0;
    cpl_o[CplRefill] = '0;
  end

  // Execute
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned preg = 0; preg < NumIntPregs; preg++) int_regs_q[preg] <= '0;
      for (int unsigned preg = 0; preg < NumFpPregs; preg++) fp_regs_q[preg] <= '0;
      cpl_q <= '0;
      fp_stage_q <= '0;
      for (int unsigned stage = 0; stage < MulStages; stage++) mul_stage_q[stage] <= '0;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        divider_q[thread] <= '0;
        csr_q[thread] <= '0;
        csr_q[thread].mstatus <= MstatusFixed;
      end
      div_cpl_valid_q <= 1'b0;
      div_cpl_thread_q <= '0;
      div_pointer_q <= '0;
      random_q <= seed ^ 64'h2545_f491_4f6c_dd1d;
      late_cpls.delete();
      exec_cycle = 0;
    end else begin
      csr_file_t csr[NumThreads];
      divider_t divider[NumThreads];
      logic [63:0] random;
      cpl_t alu_br_cpl;
      int oldest;
      random = random_q;
      alu_br_cpl = '0;
      exec_cycle++;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        csr[thread] = csr_q[thread];
        divider[thread] = divider_q[thread];
      end

      // Integer ports and the branch unit
      for (int unsigned port = 0; port <= PortAlu1; port++) begin
        issue_uop_t uop;
        cpl_t cpl;
        xlen_t a;
        xlen_t b;
        xlen_t result;
        uop = issue_i[port].uop;
        a = read_reg(uop.src1_class, uop.src1);
        b = read_reg(uop.src2_class, uop.src2);
        cpl = '0;
        result = '0;
        if (issue_i[port].valid) begin
          cpl.valid = 1'b1;
          cpl.thread = uop.thread;
          cpl.seq = uop.seq;
          cpl.rob_idx = uop.rob_idx;
          if (port == int'(PortAluBr)) cpl.target = uop.pc + 4;
          if (uop.uop_class == UopAlu) begin
            result = alu_result(uop.insn, a, b);
          end else begin
            unique case (uop.insn[6:0])
              OpAuipc: result = uop.pc + imm_u(uop.insn);
              OpJal: begin
                result = uop.pc + 4;
                cpl.target = uop.pc + imm_j(uop.insn);
              end
              OpJalr: begin
                result = uop.pc + 4;
                cpl.target = (a + imm_i(uop.insn)) & ~xlen_t'(1);
              end
              OpBranch: begin
                if (branch_taken(uop.insn, a, b)) cpl.target = uop.pc + imm_b(uop.insn);
              end
              OpSystem: begin
                if (uop.insn == InsnMret) begin
                  cpl.target = csr[uop.thread].mepc;
                end else if (uop.insn[14:12] != 3'd0) begin
                  logic [11:0] address;
                  xlen_t operand;
                  xlen_t value;
                  logic writes;
                  address = uop.insn[31:20];
                  operand = uop.insn[14] ? xlen_t'(uop.insn[19:15]) : a;
                  writes  = uop.insn[13:12] == 2'b01 || uop.insn[19:15] != '0;
                  result  = csr_read(csr[uop.thread], address);
                  unique case (uop.insn[13:12])
                    2'b01:   value = operand;
                    2'b10:   value = result | operand;
                    default: value = result & ~operand;
                  endcase
                  if (!csr_known(address) || (writes && address[11:10] == 2'b11)) begin
                    cpl.exception = 1'b1;
                    cpl.cause = CauseIllegal;
                  end else if (writes) begin
                    csr[uop.thread] = csr_write(csr[uop.thread], address, value);
                  end
                end
              end
              default: ;
            endcase
            if (cpl.target[1:0] != 2'b00) begin
              cpl.exception = 1'b1;
              cpl.cause = CauseFetchMisaligned;
            end
            cpl.mispredict = !cpl.exception && cpl.target != uop.pred_npc;
          end
          if (!cpl.exception) begin
            if (uop.dst_class == RegInt && uop.dst != '0) int_regs_q[uop.dst] <= result;
            if (uop.dst_class == RegFp) fp_regs_q[uop.dst] <= result;
          end

          // Hold back the completion of a conditional branch of a listed thread
          if (port == int'(PortAluBr) && uop.insn[6:0] == OpBranch &&
              late_branch_mask[uop.thread]) begin
            late_cpls.push_back('{cpl: cpl, due: exec_cycle + longint'(late_branch_delay) - 1});
            cpl = '0;
          end
        end
        if (port == int'(PortAluBr)) alu_br_cpl = cpl;
        cpl_q[port] <= cpl;
      end

      // Drop the late completions that a flush kills
      for (int index = late_cpls.size() - 1; index >= 0; index--) begin
        if (killed(flush_i[late_cpls[index].cpl.thread], late_cpls[index].cpl.seq))
          late_cpls.delete(index);
      end

      // Send the oldest due late completion on the ALU/BR completion slot
      // The completion of this cycle waits behind it instead. Waiting for a free slot would
      // hold the late completions back for good while a thread spins on its end jump, which
      // presents a jump on this port in every cycle.
      oldest = -1;
      for (int index = 0; index < late_cpls.size(); index++) begin
        if (late_cpls[index].due <= exec_cycle &&
            (oldest < 0 || late_cpls[index].due < late_cpls[oldest].due))
          oldest = index;
      end
      if (oldest >= 0) begin
        cpl_q[PortAluBr] <= late_cpls[oldest].cpl;
        late_cpls.delete(oldest);
        if (alu_br_cpl.valid && !killed(flush_i[alu_br_cpl.thread], alu_br_cpl.seq))
          late_cpls.push_back('{cpl: alu_br_cpl, due: exec_cycle});
      end

      // FP port, result written in S+2
      if (fp_stage_q.valid && !killed(flush_i[fp_stage_q.uop.thread], fp_stage_q.uop.seq)) begin
        if (fp_stage_q.uop.dst_class == RegInt && fp_stage_q.uop.dst != '0) begin
          int_regs_q[fp_stage_q.uop.dst] <= fp_stage_q.result;
        end
        if (fp_stage_q.uop.dst_class == RegFp) fp_regs_q[fp_stage_q.uop.dst] <= fp_stage_q.result;
      end
      fp_stage_q.valid <= issue_i[PortFp].valid;
      fp_stage_q.uop <= issue_i[PortFp].uop;
      fp_stage_q.result <= fp_result(
          issue_i[PortFp].uop.insn,
          read_reg(
              issue_i[PortFp].uop.src1_class, issue_i[PortFp].uop.src1
          ),
          read_reg(
              issue_i[PortFp].uop.src2_class, issue_i[PortFp].uop.src2)
      );

      // Multiplier, result written in S+3
      begin
        stage_t last;
        last = mul_stage_q[MulStages-1];
        if (last.valid && !killed(
                flush_i[last.uop.thread], last.uop.seq
            ) && last.uop.dst_class == RegInt && last.uop.dst != '0) begin
          int_regs_q[last.uop.dst] <= last.result;
        end
      end
      for (int unsigned stage = MulStages - 1; stage > 0; stage--) begin
        mul_stage_q[stage] <= mul_stage_q[stage-1];
        if (killed(flush_i[mul_stage_q[stage-1].uop.thread], mul_stage_q[stage-1].uop.seq)) begin
          mul_stage_q[stage].valid <= 1'b0;
        end
      end
      mul_stage_q[0].valid <= issue_i[PortMdu].valid && issue_i[PortMdu].uop.uop_class == UopMul;
      mul_stage_q[0].uop <= issue_i[PortMdu].uop;
      mul_stage_q[0].result <= mul_result(
          issue_i[PortMdu].uop.insn,
          read_reg(
              issue_i[PortMdu].uop.src1_class, issue_i[PortMdu].uop.src1
          ),
          read_reg(
              issue_i[PortMdu].uop.src2_class, issue_i[PortMdu].uop.src2)
      );

      // Divide completion of this cycle writes its result and frees the divider
      if (div_cpl_valid_q) begin
        divider_t done;
        done = divider[div_cpl_thread_q];
        if (!killed(
                flush_i[done.uop.thread], done.uop.seq
            ) && done.uop.dst_class == RegInt && done.uop.dst != '0) begin
          int_regs_q[done.uop.dst] <= done.result;
        end
        divider[div_cpl_thread_q].busy = 1'b0;
      end

      // Dividers count down and drop killed divides
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        if (divider[thread].busy) begin
          if (killed(flush_i[thread], divider[thread].uop.seq)) begin
            divider[thread].busy = 1'b0;
          end else if (divider[thread].remaining > 0) begin
            divider[thread].remaining--;
          end
        end
      end

      // Start a divide
      if (issue_i[PortMdu].valid && issue_i[PortMdu].uop.uop_class == UopDiv) begin
        issue_uop_t uop;
        int span;
        uop = issue_i[PortMdu].uop;
        random = next_random(random);
        span = div_latency_max - div_latency + 1;
        divider[uop.thread].busy = 1'b1;
        divider[uop.thread].uop = uop;
        divider[uop.thread].remaining = div_latency - 1 + int'(random % 64'(span));
        divider[uop.thread].result = div_result(uop.insn, read_reg(uop.src1_class, uop.src1),
                                                read_reg(uop.src2_class, uop.src2));
      end

      // Choose the next divide completion, rotating over threads
      begin
        logic found;
        thread_t chosen;
        found  = 1'b0;
        chosen = '0;
        for (int unsigned offset = 0; offset < NumThreads; offset++) begin
          thread_t thread;
          thread = thread_t'((int'(div_pointer_q) + offset) % NumThreads);
          if (!found && divider[thread].busy && divider[thread].remaining == 0 &&
              !(div_cpl_valid_q && div_cpl_thread_q == thread)) begin
            found  = 1'b1;
            chosen = thread;
          end
        end
        div_cpl_valid_q  <= found;
        div_cpl_thread_q <= chosen;
        if (found) div_pointer_q <= thread_t'((int'(chosen) + 1) % NumThreads);
      end

      // Retired traps, FP writes and returns update the CSRs
      for (int unsigned slot = 0; slot < NumRetireSlots; slot++) begin
        retire_t retired;
        retired = retire_i[slot];
        if (retired.valid) begin
          if (retired.trap) begin
            csr[retired.thread].mepc = retired.pc;
            csr[retired.thread].mcause = {retired.intr, 57'd0, retired.cause};
            csr[retired.thread].mtval = '0;
            csr[retired.thread].mstatus = (csr[retired.thread].mstatus & ~(MstatusMpie | MstatusMie)) |
                MstatusMpp | ((csr[retired.thread].mstatus & MstatusMie) << 4);
          end else if (retired.insn == InsnMret) begin
            csr[retired.thread].mstatus = (csr[retired.thread].mstatus & ~(MstatusMpp | MstatusMie)) |
                MstatusMpie | ((csr[retired.thread].mstatus & MstatusMpie) >> 4);
          end else if (retired.rd_class == RegFp && (csr[retired.thread].mstatus & MstatusFs) != '0) begin
            csr[retired.thread].mstatus |= MstatusFs;
          end
        end
      end

      // Load results from the LSU
      for (int unsigned port = 0; port < 2; port++) begin
        if (lsu_write_i[port].valid) begin
          if (lsu_write_i[port].rclass == RegInt && lsu_write_i[port].preg != '0) begin
            int_regs_q[lsu_write_i[port].preg] <= lsu_write_data_i[port];
          end
          if (lsu_write_i[port].rclass == RegFp) begin
            fp_regs_q[lsu_write_i[port].preg] <= lsu_write_data_i[port];
          end
        end
      end

      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        csr_q[thread] <= csr[thread];
        divider_q[thread] <= divider[thread];
      end
      random_q <= random;
    end
  end

  // Port rules
  for (genvar port = 0; port < NumIssuePorts; port++) begin : gen_port_checks
    if (port == PortAlu0 || port == PortAlu1) begin : gen_alu
      `YSMT_ASSERT(AluClass, !issue_i[port].valid || issue_i[port].uop.uop_class == UopAlu)
    end else if (port == PortAluBr) begin : gen_branch
      `YSMT_ASSERT(BranchClass,
                   !issue_i[port].valid || issue_i[port].uop.uop_class inside {UopAlu, UopBranch})
    end else if (port == PortMdu) begin : gen_mdu
      `YSMT_ASSERT(MduClass,
                   !issue_i[port].valid || issue_i[port].uop.uop_class inside {UopMul, UopDiv})
      `YSMT_ASSERT(DivideWhenIdle,
                   !(issue_i[port].valid && issue_i[port].uop.uop_class == UopDiv) ||
                   div_idle_o[issue_i[port].uop.thread])
    end else if (port == PortFp) begin : gen_fp
      `YSMT_ASSERT(FpClass, !issue_i[port].valid || issue_i[port].uop.uop_class == UopFp)
    end
    `YSMT_ASSERT(NotKilled, !issue_i[port].valid || !seq_killed(
                 flush_i[issue_i[port].uop.thread], issue_i[port].uop.seq))
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
