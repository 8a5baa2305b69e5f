// Reset check of the engine netlist from unknown values

`timescale 1ns / 1ps

module ysmt_gate_reset_tb;

  // Port widths and sizes of the netlist, set by the script
  parameter Threads = 4;
  parameter RobRows = 64;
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

  // Wait states allowed in one APB access phase
  localparam ApbWaitLimit = 4;

  localparam real ClockPeriod = 3.125;

  // Widths of the package types
  localparam ThreadW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam RobIdxW = $clog2(RobRows) + 2;
  localparam SeqW = RobIdxW + 1;
  localparam RobCountW = $clog2(RobRows * 4 + 1);
  localparam PregW = 8;
  localparam QueueCountW = 6;
  localparam SqIdxW = 5;
  localparam CauseW = 6;

  reg                  clk;
  reg                  rst_n;
  reg                  apb_psel;
  reg                  apb_penable;
  reg           [11:0] apb_paddr;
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
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (1'b0),
      .apb_paddr_i   (apb_paddr),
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

  // Field kinds
  localparam KindControl = 0;
  localparam KindData = 1;
  localparam KindStatus = 2;

  localparam NumPorts = 10;
  localparam MaxFields = 64;
  localparam MaxElements = 8;

  // Port and field tables
  reg     [8*16-1:0] port_name                              [0:NumPorts-1];
  integer            port_count                             [0:NumPorts-1];
  integer            port_width                             [0:NumPorts-1];
  integer            port_element                           [0:NumPorts-1];
  integer            port_first_field                       [0:NumPorts-1];
  integer            port_fields                            [0:NumPorts-1];
  reg     [8*20-1:0] field_name                             [0:MaxFields-1];
  integer            field_width                            [0:MaxFields-1];
  integer            field_kind                             [0:MaxFields-1];
  integer            fields;
  integer            field_unknown                          [0:MaxFields-1];
  reg     [ MaxElements-1:0] field_elements                 [0:MaxFields-1];
  integer            field_errors                           [0:MaxFields-1];

  // Start a port of count elements, each with a valid as its top bit when it has data fields
  task add_port(input integer port, input [8*16-1:0] name, input integer count,
                input integer width);
    begin
      port_name[port] = name;
      port_count[port] = count;
      port_width[port] = width;
      port_element[port] = 0;
      port_first_field[port] = fields;
      port_fields[port] = 0;
    end
  endtask

  // Append a field to the port, most significant field first
  task add_field(input integer port, input [8*20-1:0] name, input integer width,
                 input integer kind);
    begin
      field_name[fields] = name;
      field_width[fields] = width;
      field_kind[fields] = kind;
      port_element[port] = port_element[port] + width;
      port_fields[port] = port_fields[port] + 1;
      fields = fields + 1;
    end
  endtask

  // Describe the output structs of the package
  task build_tables;
    integer port;
    begin
      fields = 0;
      add_port(0, "fe_accept_o", Threads, AcceptW);
      add_field(0, "", 3, KindControl);

      add_port(1, "redirect_o", Threads, RedirectW);
      add_field(1, "valid", 1, KindControl);
      add_field(1, "kind", 3, KindData);
      add_field(1, "pc", 64, KindData);

      add_port(2, "issue_o", IssuePorts, IssueW);
      add_field(2, "valid", 1, KindControl);
      add_field(2, "uop.thread", ThreadW, KindData);
      add_field(2, "uop.seq", SeqW, KindData);
      add_field(2, "uop.rob_idx", RobIdxW, KindData);
      add_field(2, "uop.uop_class", 3, KindData);
      add_field(2, "uop.insn", 32, KindData);
      add_field(2, "uop.pc", 64, KindData);
      add_field(2, "uop.pred_npc", 64, KindData);
      add_field(2, "uop.src1_class", 2, KindData);
      add_field(2, "uop.src1", PregW, KindData);
      add_field(2, "uop.src2_class", 2, KindData);
      add_field(2, "uop.src2", PregW, KindData);
      add_field(2, "uop.dst_class", 2, KindData);
      add_field(2, "uop.dst", PregW, KindData);
      add_field(2, "uop.sq_idx", SqIdxW, KindData);

      add_port(3, "flush_o", Threads, FlushW);
      add_field(3, "valid", 1, KindControl);
      add_field(3, "all", 1, KindData);
      add_field(3, "boundary", SeqW, KindData);

      add_port(4, "retire_o", RetireSlots, RetireW);
      add_field(4, "valid", 1, KindControl);
      add_field(4, "thread", ThreadW, KindData);
      add_field(4, "trap", 1, KindData);
      add_field(4, "intr", 1, KindData);
      add_field(4, "cause", CauseW, KindData);
      add_field(4, "insn", 32, KindData);
      add_field(4, "pc", 64, KindData);
      add_field(4, "npc", 64, KindData);
      add_field(4, "rd_class", 2, KindData);
      add_field(4, "rd", 5, KindData);
      add_field(4, "rd_wdata", 64, KindData);
      add_field(4, "store", 1, KindData);

      add_port(5, "rf_read_o", RetireSlots, RfReadW);
      add_field(5, "valid", 1, KindControl);
      add_field(5, "rclass", 2, KindData);
      add_field(5, "preg", PregW, KindData);

      add_port(6, "apb_prdata_o", 1, 32);
      add_field(6, "", 32, KindStatus);

      add_port(7, "apb_pready_o", 1, 1);
      add_field(7, "", 1, KindControl);

      add_port(8, "apb_pslverr_o", 1, 1);
      add_field(8, "", 1, KindControl);

      add_port(9, "status_o", Threads, StatusW);
      add_field(9, "state", 2, KindStatus);
      add_field(9, "rob_count", RobCountW, KindStatus);
      add_field(9, "iq0_count", QueueCountW, KindStatus);
      add_field(9, "iq1_count", QueueCountW, KindStatus);
      add_field(9, "mq_count", QueueCountW, KindStatus);
      add_field(9, "fq_count", QueueCountW, KindStatus);
      add_field(9, "int_regs", PregW + 1, KindStatus);
      add_field(9, "fp_regs", PregW + 1, KindStatus);
      add_field(9, "retired", 32, KindStatus);
      add_field(9, "issued", 32, KindStatus);
      add_field(9, "replayed", 32, KindStatus);
      add_field(9, "replay_throttled", 1, KindStatus);
      add_field(9, "miss_throttled", 1, KindStatus);

      // Check the tables against the port widths of the netlist
      for (port = 0; port < NumPorts; port = port + 1) begin
        if (port_element[port] * port_count[port] != port_width[port]) begin
          $display("FAIL gate-x: %0s is %0d bits in the netlist, the field table gives %0d x %0d",
                   port_name[port], port_width[port], port_count[port], port_element[port]);
          $finish;
        end
      end
    end
  endtask

  // Read one output port
  function [4095:0] port_value(input integer port);
    begin
      case (port)
        0: port_value = fe_accept;
        1: port_value = redirect;
        2: port_value = issue;
        3: port_value = flush;
        4: port_value = retire;
        5: port_value = rf_read;
        6: port_value = apb_prdata;
        7: port_value = apb_pready;
        8: port_value = apb_pslverr;
        default: port_value = status;
      endcase
    end
  endfunction

  integer cycle;
  integer control_unknown;
  integer data_unknown;
  integer unqualified;
  integer known_from;
  integer errors;
  integer reported;
  integer apb_errors;
  integer waits;

  // APB slave rules: pready low in reset, pslverr low while pready is low
  task check_apb_rules;
    begin
      if (!rst_n && apb_pready !== 1'b0) begin
        apb_errors = apb_errors + 1;
        if (apb_errors <= 5) $display("ERROR cycle %0d: apb_pready %b while rst_ni is low", cycle, apb_pready);
      end
      if (apb_pslverr !== 1'b0 && apb_pready !== 1'b1) begin
        apb_errors = apb_errors + 1;
        if (apb_errors <= 5)
          $display("ERROR cycle %0d: apb_pslverr %b while apb_pready is %b", cycle, apb_pslverr,
                   apb_pready);
      end
    end
  endtask

  // Count the unknown bits of every field, and those that no known output qualifies
  // A data field is qualified while the valid of its element is known low. A status field
  // and the read data are never qualified.
  task scan_outputs;
    integer port;
    integer element;
    integer field;
    integer msb;
    integer bit_index;
    integer unknown;
    reg [4095:0] value;
    reg valid;
    begin
      control_unknown = 0;
      data_unknown = 0;
      unqualified = 0;
      for (field = 0; field < fields; field = field + 1) begin
        field_unknown[field] = 0;
        field_elements[field] = 0;
        field_errors[field] = 0;
      end
      for (port = 0; port < NumPorts; port = port + 1) begin
        value = port_value(port);
        for (element = 0; element < port_count[port]; element = element + 1) begin
          msb = (element + 1) * port_element[port] - 1;
          valid = value[msb];
          for (field = port_first_field[port]; field < port_first_field[port] + port_fields[port];
               field = field + 1) begin
            unknown = 0;
            for (bit_index = msb - field_width[field] + 1; bit_index <= msb;
                 bit_index = bit_index + 1) begin
              if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) begin
                unknown = unknown + 1;
              end
            end
            if (unknown != 0) begin
              field_unknown[field] = field_unknown[field] + unknown;
              field_elements[field][element] = 1'b1;
              if (field_kind[field] == KindControl) begin
                control_unknown = control_unknown + unknown;
              end else begin
                data_unknown = data_unknown + unknown;
                if (field_kind[field] == KindStatus || valid !== 1'b0) begin
                  unqualified = unqualified + unknown;
                  field_errors[field] = field_errors[field] + unknown;
                end
              end
            end
            msb = msb - field_width[field];
          end
        end
      end
    end
  endtask

  // Print the unknown fields with their elements and qualifier
  task print_fields(input [8*8-1:0] tag, input failing_only);
    integer port;
    integer field;
    integer element;
    begin
      for (port = 0; port < NumPorts; port = port + 1) begin
        for (field = port_first_field[port]; field < port_first_field[port] + port_fields[port];
             field = field + 1) begin
          if (field_unknown[field] != 0 && (!failing_only || field_errors[field] != 0 ||
                                            field_kind[field] == KindControl)) begin
            $write("%0s %0s", tag, port_name[port]);
            if (field_name[field] != 0) $write(".%0s", field_name[field]);
            $write(" %0d bits, elements", field_unknown[field]);
            for (element = 0; element < port_count[port]; element = element + 1) begin
              if (field_elements[field][element]) $write(" %0d", element);
            end
            if (field_kind[field] == KindControl) begin
              $write(", control output\n");
            end else if (field_errors[field] != 0) begin
              $write(", %0d bits not qualified\n", field_errors[field]);
            end else begin
              $write(", qualified by valid low\n");
            end
          end
        end
      end
    end
  endtask

  // Check the outputs in the middle of every cycle
  task check_outputs;
    begin
      scan_outputs;
      if (control_unknown != 0 || unqualified != 0) begin
        if (control_unknown != 0) known_from = cycle + 1;
        if (cycle >= KnownBy) begin
          errors = errors + 1;
          if (errors <= 5) begin
            $display("ERROR cycle %0d: %0d unknown control bits, %0d unknown bits not qualified",
                     cycle, control_unknown, unqualified);
            print_fields("ERROR  ", 1);
          end
        end
      end
    end
  endtask

  // Read every register that software reads and check the data of the access phase
  task read_registers;
    integer index;
    integer thread;
    integer offset;
    reg [11:0] address;
    begin
      for (index = 0; index < 7 + Threads * 6 + Threads * 7; index = index + 1) begin
        if (index < 7) begin
          address = index * 4;
        end else if (index < 7 + Threads * 6) begin
          thread = (index - 7) / 6;
          offset = (index - 7) % 6;
          address = 12'h104 + thread * 32 + offset * 4;
        end else begin
          thread = (index - 7 - Threads * 6) / 7;
          offset = (index - 7 - Threads * 6) % 7;
          address = 12'h200 + thread * 32 + offset * 4;
        end
        apb_psel = 1'b1;
        apb_paddr = address;
        @(posedge clk);
        apb_penable = 1'b1;
        #(ClockPeriod / 2);

        // Hold the access phase until pready is high
        waits = 0;
        while (apb_pready !== 1'b1 && waits <= ApbWaitLimit) begin
          check_apb_rules;
          waits = waits + 1;
          @(posedge clk);
          #(ClockPeriod / 2);
        end
        check_apb_rules;
        if (waits > ApbWaitLimit) begin
          errors = errors + 1;
          $display("ERROR read of 0x%03h: apb_pready %b for %0d cycles", address, apb_pready, waits);
        end
        if (^apb_prdata === 1'bx || apb_pslverr !== 1'b0) begin
          errors = errors + 1;
          $display("ERROR read of 0x%03h: prdata %h, pslverr %b", address, apb_prdata, apb_pslverr);
        end
        @(posedge clk);
        apb_psel = 1'b0;
        apb_penable = 1'b0;
      end
      $display("gate-x: %0d registers read", index);
    end
  endtask

  initial begin
    errors = 0;
    apb_errors = 0;
    known_from = -ResetCycles;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = 12'h000;
    build_tables;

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
      check_apb_rules;
      if (cycle == 0 || cycle == CheckCycles - 1) begin
        $display("gate-x: cycle %0d, %0d unknown control bits, %0d unknown data and status bits",
                 cycle, control_unknown, data_unknown);
      end
      @(posedge clk);
    end

    // Report the unknown fields of the last idle cycle
    $display("control outputs known from cycle %0d after reset", known_from);
    $display("unknown data and status bits at the end: %0d", data_unknown);
    $display("unknown bits not qualified at the end: %0d", unqualified);
    print_fields("unknown", 0);
    reported = errors;

    // Read the registers after the idle cycles
    read_registers;

    if (errors == 0 && apb_errors == 0) begin
      $display("PASS gate-x");
    end else begin
      $display("FAIL gate-x: %0d cycles from cycle %0d on with unknown control bits or unqualified unknown bits, %0d failed register reads, %0d cycles that break the APB reset and error rules",
               reported, KnownBy, errors - reported, apb_errors);
    end
    $finish;
  end

endmodule
