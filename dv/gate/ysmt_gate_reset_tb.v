// Reset check of the engine netlist from unknown values

`timescale 1ns / 1ps

module ysmt_gate_reset_tb;

  // Port widths of the netlist, set by the script
  parameter Threads = 4;
  parameter IssuePorts = 7;
  parameter RetireSlots = 4;
  parameter AcceptW = 12;
  parameter RedirectW = 4;
  parameter IssueW = 7;
  parameter FlushW = 4;
  parameter RetireW = 4;
  parameter RfReadW = 4;
  parameter StatusW = 4;

  // Run length in cycles
  parameter ResetCycles = 8;
  parameter CheckCycles = 200;
  parameter KnownBy = 0;

  localparam real ClockPeriod = 3.125;

  reg                  clk;
  reg                  rst_n;
  wire [  AcceptW-1:0] fe_accept;
  wire [RedirectW-1:0] redirect;
  wire [   IssueW-1:0] issue;
  wire [   FlushW-1:0] flush;
  wire [  RetireW-1:0] retire;
  wire [  RfReadW-1:0] rf_read;
  wire [         31:0] apb_prdata;
  wire                 apb_pready;
  wire                 apb_pslverr;
  wire [  StatusW-1:0] status;

  // Engine with idle inputs, every divider idle
  ysmt_engine u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fe_valid_i    ('0),
      .fe_count_i    ('0),
      .fe_group_i    ('0),
      .fe_accept_o   (fe_accept),
      .redirect_o    (redirect),
      .issue_o       (issue),
      .cpl_i         ('0),
      .load_status_i ('0),
      .div_idle_i    ({Threads{1'b1}}),
      .sq_release_i  ('0),
      .flush_o       (flush),
      .retire_o      (retire),
      .rf_read_o     (rf_read),
      .rf_read_data_i('0),
      .irq_i         ('0),
      .trap_vector_i ('0),
      .apb_psel_i    (1'b0),
      .apb_penable_i (1'b0),
      .apb_pwrite_i  (1'b0),
      .apb_paddr_i   (12'h000),
      .apb_pwdata_i  (32'h0),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .status_o      (status)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Count the unknown bits of one vector
  function integer unknown_bits(input [4095:0] value, input integer width);
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) begin
          unknown_bits = unknown_bits + 1;
        end
      end
    end
  endfunction

  // Collect the valid bits, the most significant bit of every element
  function [31:0] valid_bits(input [4095:0] value, input integer width, input integer count);
    integer index;
    begin
      valid_bits = 0;
      for (index = 0; index < count; index = index + 1) begin
        valid_bits[index] = value[(index+1)*(width/count)-1];
      end
    end
  endfunction

  integer cycle;
  integer control_unknown;
  integer data_unknown;
  integer known_from;
  integer errors;
  integer total_cycles;

  // Check the outputs in the middle of every cycle
  task check_outputs;
    begin
      control_unknown = unknown_bits(fe_accept, AcceptW) +
          unknown_bits(valid_bits(redirect, RedirectW, Threads), Threads) +
          unknown_bits(valid_bits(issue, IssueW, IssuePorts), IssuePorts) +
          unknown_bits(valid_bits(flush, FlushW, Threads), Threads) +
          unknown_bits(valid_bits(retire, RetireW, RetireSlots), RetireSlots) +
          unknown_bits(valid_bits(rf_read, RfReadW, RetireSlots), RetireSlots) +
          unknown_bits(apb_pready, 1) + unknown_bits(apb_pslverr, 1);
      data_unknown = unknown_bits(fe_accept, AcceptW) + unknown_bits(redirect, RedirectW) +
          unknown_bits(issue, IssueW) + unknown_bits(flush, FlushW) +
          unknown_bits(retire, RetireW) + unknown_bits(rf_read, RfReadW) +
          unknown_bits(apb_prdata, 32) + unknown_bits(apb_pready, 1) +
          unknown_bits(apb_pslverr, 1) + unknown_bits(status, StatusW) - control_unknown;
      if (control_unknown != 0) begin
        known_from = cycle + 1;
        if (cycle >= KnownBy) begin
          errors = errors + 1;
          if (errors <= 20) begin
            $display("ERROR cycle %0d: %0d unknown control bits", cycle, control_unknown);
            $display("  fe_accept_o %b", fe_accept);
            $display("  redirect_o.valid %b", valid_bits(redirect, RedirectW, Threads));
            $display("  issue_o.valid %b", valid_bits(issue, IssueW, IssuePorts));
            $display("  flush_o.valid %b", valid_bits(flush, FlushW, Threads));
            $display("  retire_o.valid %b", valid_bits(retire, RetireW, RetireSlots));
            $display("  rf_read_o.valid %b", valid_bits(rf_read, RfReadW, RetireSlots));
            $display("  apb_pready_o %b apb_pslverr_o %b", apb_pready, apb_pslverr);
          end
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    known_from = -ResetCycles;
    total_cycles = ResetCycles + CheckCycles;

    // Hold reset, then release it a quarter cycle after a rising edge
    rst_n = 1'b0;
    $display("gate-x: reset asserted for %0d cycles", ResetCycles);
    @(posedge clk);
    for (cycle = -ResetCycles; cycle < CheckCycles; cycle = cycle + 1) begin
      if (cycle == 0) begin
        #(ClockPeriod / 4) rst_n = 1'b1;
        $display("gate-x: reset released, checking %0d cycles", CheckCycles);
        #(ClockPeriod / 4);
      end else begin
        #(ClockPeriod / 2);
      end
      check_outputs;
      if (cycle == 0 || cycle == CheckCycles - 1) begin
        $display("gate-x: cycle %0d, %0d unknown control bits, %0d unknown data and status bits",
                 cycle, control_unknown, data_unknown);
      end
      @(posedge clk);
    end

    // Report the first cycle from which every control bit stayed known
    $display("control outputs known from cycle %0d after reset", known_from);
    $display("unknown data and status bits at the end: %0d", data_unknown);
    if (errors == 0) begin
      $display("PASS gate-x");
    end else begin
      $display("FAIL gate-x: %0d cycles from cycle %0d on with unknown control bits", errors, KnownBy);
    end
    $finish;
  end

endmodule
