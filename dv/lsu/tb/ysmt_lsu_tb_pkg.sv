// Load-store unit testbench package

package ysmt_lsu_tb_pkg;
  import ysmt_lsu_pkg::*;

  localparam int unsigned Never = 32'h7fff_ffff;
  localparam longint Unresolved = 64'h7fff_ffff_ffff_ffff;

  // Random numbers from one seeded generator, so that a seed names a run
  longint unsigned rand_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic void rand_seed(int unsigned seed);
    rand_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'h2545_f491_4f6c_dd1d);
    if (rand_state == 0) rand_state = 1;
  endfunction

  function automatic longint unsigned rand64();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 7;
    rand_state ^= rand_state << 17;
    return rand_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(rand64() % longint'(limit));
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rand_below(high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic bit chance_permille(int unsigned permille);
    return rand_below(1000) < permille;
  endfunction

  // Read a plusarg number with a default
  function automatic int unsigned arg(string name, int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic string arg_string(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  // Initial memory content of one byte
  function automatic byte unsigned initial_byte(paddr_t addr);
    longint unsigned mix;
    mix = longint'(addr) * 64'h9e37_79b9_7f4a_7c15;
    return byte'(mix >> 56);
  endfunction

  // Access kinds of the program generator
  typedef enum int {
    KindLb, KindLh, KindLw, KindLd, KindLbu, KindLhu, KindLwu, KindFlw, KindFld,
    KindSb, KindSh, KindSw, KindSd, KindFsw, KindFsd, KindFence
  } access_e;

  localparam int unsigned NumKinds = 16;

  function automatic string kind_name(access_e kind);
    string names[NumKinds] = '{"lb", "lh", "lw", "ld", "lbu", "lhu", "lwu", "flw", "fld",
                               "sb", "sh", "sw", "sd", "fsw", "fsd", "fence"};
    return names[kind];
  endfunction

  function automatic bit kind_is_load(access_e kind);
    return kind <= KindFld;
  endfunction

  function automatic bit kind_is_store(access_e kind);
    return kind >= KindSb && kind <= KindFsd;
  endfunction

  function automatic size_e kind_size(access_e kind);
    case (kind)
      KindLb, KindLbu, KindSb: return Size1;
      KindLh, KindLhu, KindSh: return Size2;
      KindLw, KindLwu, KindFlw, KindSw, KindFsw: return Size4;
      default: return Size8;
    endcase
  endfunction

  // Encode the instruction word of an access with immediate imm
  function automatic insn_t encode(access_e kind, logic [11:0] imm, logic [4:0] rd, logic [4:0] rs1);
    logic [2:0] funct3;
    logic [6:0] opcode;
    case (kind)
      KindLb, KindSb: funct3 = 3'b000;
      KindLh, KindSh: funct3 = 3'b001;
      KindLw, KindSw, KindFlw, KindFsw: funct3 = 3'b010;
      KindLd, KindSd, KindFld, KindFsd: funct3 = 3'b011;
      KindLbu: funct3 = 3'b100;
      KindLhu: funct3 = 3'b101;
      default: funct3 = 3'b110;
    endcase
    case (kind)
      KindFlw, KindFld: opcode = OpcodeLoadFp;
      KindSb, KindSh, KindSw, KindSd: opcode = OpcodeStore;
      KindFsw, KindFsd: opcode = OpcodeStoreFp;
      default: opcode = OpcodeLoad;
    endcase
    if (kind_is_store(kind)) return {imm[11:5], rd, rs1, funct3, imm[4:0], opcode};
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  // Format the bytes of a load as the register file receives them
  function automatic xlen_t format_load(access_e kind, xlen_t raw);
    case (kind)
      KindLb: return {{56{raw[7]}}, raw[7:0]};
      KindLh: return {{48{raw[15]}}, raw[15:0]};
      KindLw: return {{32{raw[31]}}, raw[31:0]};
      KindLbu: return {56'b0, raw[7:0]};
      KindLhu: return {48'b0, raw[15:0]};
      KindLwu: return {32'b0, raw[31:0]};
      KindFlw: return {32'hffff_ffff, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  `include "ysmt_lsu_tb_op.svh"
  `include "ysmt_lsu_tb_cache.svh"
  `include "ysmt_lsu_tb_ref.svh"
  `include "ysmt_lsu_tb_core.svh"
  `include "ysmt_lsu_tb_directed.svh"

endpackage
