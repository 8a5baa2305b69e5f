// 1R1W RAM wrapper

`include "ysmt_assert.svh"

module ysmt_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned DataW = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             write_i,
    input  logic [AddrW-1:0] write_addr_i,
    input  logic [DataW-1:0] write_data_i,
    input  logic             read_i,
    input  logic [AddrW-1:0] read_addr_i,
    output logic [DataW-1:0] read_data_o
);

  logic [DataW-1:0] mem_q[Depth];
  logic [DataW-1:0] read_data_q;

  // Write port
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem_q[write_addr_i] <= write_data_i;
    end
  end

  // Registered read, old data on a same-address write
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_q <= mem_q[read_addr_i];
    end
  end

  assign read_data_o = read_data_q;

  `YSMT_ASSERT_KNOWN(WriteEnableKnown, write_i)
  `YSMT_ASSERT_KNOWN(ReadEnableKnown, read_i)

  // Check addresses only where the range leaves spare codes
  if (Depth < (1 << AddrW)) begin : gen_range_check
    `YSMT_ASSERT(WriteAddrInRange, write_i |-> write_addr_i < AddrW'(Depth))
    `YSMT_ASSERT(ReadAddrInRange, read_i |-> read_addr_i < AddrW'(Depth))
  end

endmodule
