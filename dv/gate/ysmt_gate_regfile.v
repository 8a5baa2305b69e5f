// Register-file macro models for gate-level simulation

`timescale 1ns / 1ps

module ysmt_gate_regfile #(
    parameter Depth = 32,
    parameter DataW = 46,
    parameter AddrW = 5
) (
    input                  read_clk_i,
    input                  write_clk_i,
    input                  read_i,
    input      [AddrW-1:0] read_addr_i,
    output reg [DataW-1:0] read_data_o,
    input                  write_i,
    input      [AddrW-1:0] write_addr_i,
    input      [DataW-1:0] write_data_i,
    input      [DataW-1:0] write_mask_i
);

  // Clock to data of the macro library
  localparam real ReadDelay = 0.218;

  reg [DataW-1:0] mem_q[0:Depth-1];
  integer row;

  // Write the masked bits
  // A write with an unknown enable or address spoils every row it can reach.
  always @(posedge write_clk_i) begin
    if (write_i === 1'b1 && ^write_addr_i !== 1'bx) begin
      mem_q[write_addr_i] <= (mem_q[write_addr_i] & ~write_mask_i) | (write_data_i & write_mask_i);
    end else if (write_i !== 1'b0) begin
      if (^write_addr_i === 1'bx) begin
        for (row = 0; row < Depth; row = row + 1) begin
          mem_q[row] <= {DataW{1'bx}};
        end
      end else begin
        mem_q[write_addr_i] <= {DataW{1'bx}};
      end
    end
  end

  // Read on the rising edge, hold while the read enable is low
  // A read of the row being written returns the old data, as the behavioural array does.
  always @(posedge read_clk_i) begin
    if (read_i === 1'b1) begin
      read_data_o <= #(ReadDelay) ((^read_addr_i === 1'bx) ? {DataW{1'bx}} : mem_q[read_addr_i]);
    end else if (read_i !== 1'b0) begin
      read_data_o <= #(ReadDelay) {DataW{1'bx}};
    end
  end

endmodule

module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);

  ysmt_gate_regfile #(
      .Depth(32),
      .DataW(46),
      .AddrW(5)
  ) u_array (
      .read_clk_i  (rclk),
      .write_clk_i (wclk),
      .read_i      (ren_in),
      .read_addr_i (raddr_in),
      .read_data_o (rdata_out),
      .write_i     (wen_in),
      .write_addr_i(waddr_in),
      .write_data_i(wdata_in),
      .write_mask_i(wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  ysmt_gate_regfile #(
      .Depth(64),
      .DataW(64),
      .AddrW(6)
  ) u_array (
      .read_clk_i  (rclk),
      .write_clk_i (wclk),
      .read_i      (ren_in),
      .read_addr_i (raddr_in),
      .read_data_o (rdata_out),
      .write_i     (wen_in),
      .write_addr_i(waddr_in),
      .write_data_i(wdata_in),
      .write_mask_i(wmask_in)
  );

endmodule
