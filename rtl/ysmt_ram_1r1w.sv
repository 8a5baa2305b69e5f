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

  // Register-file macro choice
  // Synthesis of the engine defines YSMT_RAM_MACROS and places an array over 4,096 bits in
  // columns of the smallest ASAP7 register-file macro that holds its depth. Simulation and
  // unit synthesis keep the behavioural array.
  localparam int unsigned MacroMinBits = 4096;
`ifdef YSMT_RAM_MACROS
  localparam bit UseMacro = (Depth * DataW > MacroMinBits) && (Depth <= 128);
`else
  localparam bit UseMacro = 1'b0;
`endif
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroW = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned NumColumns = (DataW + MacroW - 1) / MacroW;
  localparam int unsigned PaddedW = NumColumns * MacroW;

  if (UseMacro) begin : gen_macro
    logic [PaddedW-1:0] write_padded;
    logic [PaddedW-1:0] read_padded;
    logic [MacroAddrW-1:0] macro_write_addr;
    logic [MacroAddrW-1:0] macro_read_addr;

    assign write_padded = PaddedW'(write_data_i);
    assign macro_write_addr = MacroAddrW'(write_addr_i);
    assign macro_read_addr = MacroAddrW'(read_addr_i);

    // Macro columns
    // The macro keeps its output while ren_in is low, as the registered read below does.
    for (genvar column = 0; column < NumColumns; column++) begin : gen_column
      logic [MacroW-1:0] write_slice;
      logic [MacroW-1:0] read_slice;

      assign write_slice = write_padded[column*MacroW+:MacroW];
      assign read_padded[column*MacroW+:MacroW] = read_slice;

      if (MacroDepth == 32) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_i),
            .raddr_in (macro_read_addr),
            .rdata_out(read_slice),
            .wen_in   (write_i),
            .waddr_in (macro_write_addr),
            .wdata_in (write_slice),
            .wmask_in ({MacroW{1'b1}})
        );
      end else if (MacroDepth == 64) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_i),
            .raddr_in (macro_read_addr),
            .rdata_out(read_slice),
            .wen_in   (write_i),
            .waddr_in (macro_write_addr),
            .wdata_in (write_slice),
            .wmask_in ({MacroW{1'b1}})
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_i),
            .raddr_in (macro_read_addr),
            .rdata_out(read_slice),
            .wen_in   (write_i),
            .waddr_in (macro_write_addr),
            .wdata_in (write_slice),
            .wmask_in ({MacroW{1'b1}})
        );
      end
    end

    assign read_data_o = read_padded[DataW-1:0];
  end else begin : gen_array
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
  end

  `YSMT_ASSERT_KNOWN(WriteEnableKnown, write_i)
  `YSMT_ASSERT_KNOWN(ReadEnableKnown, read_i)

  // Check addresses only where the range leaves spare codes
  if (Depth < (1 << AddrW)) begin : gen_range_check
    `YSMT_ASSERT(WriteAddrInRange, write_i |-> write_addr_i < AddrW'(Depth))
    `YSMT_ASSERT(ReadAddrInRange, read_i |-> read_addr_i < AddrW'(Depth))
  end

endmodule
