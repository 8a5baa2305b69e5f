// APB registers and counters

`include "ysmt_assert.svh"

module ysmt_regs
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,

    input retire_t       [NumRetireSlots-1:0]       retire_i,
    input issue_t        [ NumIssuePorts-1:0]       issue_i,
    input thread_state_e [    NumThreads-1:0]       thread_state_i,
    input logic          [    NumThreads-1:0]       miss_throttled_i,
    input logic          [    NumThreads-1:0]       replay_throttled_i,
    input logic          [    NumThreads-1:0][31:0] replayed_count_i,

    output logic                                  mode_static_o,
    output thread_shares_t [NumThreads-1:0]       shares_o,
    output thread_ctrl_t   [NumThreads-1:0]       thread_ctrl_o,
    output logic           [NumThreads-1:0][31:0] retired_count_o,
    output logic           [NumThreads-1:0][31:0] issued_count_o,
    output logic           [          15:0]       replay_threshold_o,
    output logic           [          15:0]       replay_decay_o,
    output rename_age_t                           rename_age_o
);

  localparam logic [31:0] IdValue = 32'h5953_4D54;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrMode = 12'h008;
  localparam logic [11:0] AddrReplayThreshold = 12'h00C;
  localparam logic [11:0] AddrReplayDecay = 12'h010;
  localparam logic [11:0] AddrVersion = 12'h014;
  localparam logic [11:0] AddrRenameAge = 12'h018;
  localparam logic [11:0] ThreadBase = 12'h100;
  localparam int unsigned ThreadStrideW = 5;
  localparam logic [4:0] ThreadCtrl = 5'h00;
  localparam logic [4:0] ThreadState = 5'h04;
  localparam logic [4:0] ThreadStartLo = 5'h08;
  localparam logic [4:0] ThreadStartHi = 5'h0C;
  localparam logic [4:0] ThreadRetired = 5'h10;
  localparam logic [4:0] ThreadIssued = 5'h14;
  localparam logic [4:0] ThreadReplayed = 5'h18;
  localparam logic [11:0] ShareBase = 12'h200;
  localparam int unsigned ShareFieldW = 16;
  localparam logic [15:0] ReplayThresholdReset = 16'd24;
  localparam logic [15:0] ReplayDecayReset = 16'd16;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;
  localparam rename_age_t RenameAgeReset = RenameAgeW'(16);
  localparam int unsigned IssueCountW = $clog2(NumIssuePorts + 1);
  localparam int unsigned RetireCountW = $clog2(NumRetireSlots + 1);

  logic                                  mode_static_q;
  logic           [          15:0]       replay_threshold_q;
  logic           [          15:0]       replay_decay_q;
  rename_age_t                           rename_age_q;
  xlen_t          [NumThreads-1:0]       start_pc_q;
  thread_ctrl_t   [NumThreads-1:0]       thread_ctrl_q;
  logic           [NumThreads-1:0][31:0] retired_q;
  logic           [NumThreads-1:0][31:0] issued_q;

  logic                                  ready_q;
  logic                                  access;
  logic                                  write;
  logic                                  read;
  logic                                  thread_window;
  logic           [   ThreadW-1:0]       thread_sel;
  logic           [           4:0]       thread_offset;
  logic                                  thread_hit;
  logic                                  share_window;
  logic                                  share_hit;
  thread_t                               share_thread;
  resource_e                             share_resource;
  share_t                                share_new;
  logic                                  share_refused;
  thread_shares_t [NumThreads-1:0]       shares_q;
  logic           [          31:0]       read_data;
  logic                                  address_error;
  logic                                  write_error;

  // Hold the port off while in reset
  // The flop leaves reset at the first clock edge with rst_ni high, so an access
  // phase in the first cycle after reset gets one wait state and is then served.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Decode the access phase
  assign access = apb_psel_i && apb_penable_i && ready_q;
  assign write = access && apb_pwrite_i;
  assign read = access && !apb_pwrite_i;
  assign thread_window = apb_paddr_i >= ThreadBase &&
      apb_paddr_i < ThreadBase + 12'(NumThreads << ThreadStrideW);
  assign thread_offset = apb_paddr_i[ThreadStrideW-1:0];
  assign thread_sel = ThreadW'((apb_paddr_i - ThreadBase) >> ThreadStrideW);
  assign thread_hit = thread_window && apb_paddr_i[1:0] == 2'b00 && thread_offset <= ThreadReplayed;

  // Decode a share register and check a write against its pool
  assign share_window = apb_paddr_i >= ShareBase &&
      apb_paddr_i < ShareBase + 12'(NumThreads << ThreadStrideW);
  assign share_thread = ThreadW'((apb_paddr_i - ShareBase) >> ThreadStrideW);
  assign share_resource = resource_e'(apb_paddr_i[ThreadStrideW-1:2]);
  assign share_hit = share_window && apb_paddr_i[1:0] == 2'b00 &&
      32'(apb_paddr_i[ThreadStrideW-1:2]) < NumResources;
  assign share_new.minimum = apb_pwdata_i[ShareW-1:0];
  assign share_new.cap = apb_pwdata_i[ShareFieldW+:ShareW];

  always_comb begin
    logic [ShareW+ThreadW:0] minimum_sum;
    minimum_sum = (ShareW + ThreadW + 1)'(share_new.minimum);
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (thread_t'(thread) != share_thread) begin
        minimum_sum = minimum_sum +
            (ShareW + ThreadW + 1)'(shares_q[thread][share_resource].minimum);
      end
    end
    share_refused = share_new.minimum > share_new.cap || share_new.cap > resource_pool(
        share_resource) || minimum_sum > (ShareW + ThreadW + 1)'(resource_pool(share_resource));
  end

  // Read mux and error decode
  always_comb begin
    read_data = '0;
    address_error = 1'b0;
    write_error = 1'b0;
    if (thread_hit) begin
      unique case (thread_offset)
        ThreadCtrl: write_error = 1'b0;
        ThreadState: begin
          read_data = {
            28'd0,
            replay_throttled_i[thread_sel],
            miss_throttled_i[thread_sel],
            thread_state_i[thread_sel]
          };
          write_error = 1'b1;
        end
        ThreadStartLo: read_data = start_pc_q[thread_sel][31:0];
        ThreadStartHi: read_data = start_pc_q[thread_sel][63:32];
        ThreadRetired: begin
          read_data   = retired_q[thread_sel];
          write_error = 1'b1;
        end
        ThreadIssued: begin
          read_data   = issued_q[thread_sel];
          write_error = 1'b1;
        end
        ThreadReplayed: begin
          read_data   = replayed_count_i[thread_sel];
          write_error = 1'b1;
        end
        default: address_error = 1'b1;
      endcase
    end else if (share_hit) begin
      read_data[ShareW-1:0] = shares_q[share_thread][share_resource].minimum;
      read_data[ShareFieldW+:ShareW] = shares_q[share_thread][share_resource].cap;
      write_error = share_refused;
    end else begin
      unique case (apb_paddr_i)
        AddrId: begin
          read_data   = IdValue;
          write_error = 1'b1;
        end
        AddrConfig: begin
          read_data   = {16'(RobEntries), 8'(NumCheckpoints), 4'd0, 4'(NumThreads)};
          write_error = 1'b1;
        end
        AddrMode: read_data = {31'd0, mode_static_q};
        AddrReplayThreshold: read_data = {16'd0, replay_threshold_q};
        AddrReplayDecay: read_data = {16'd0, replay_decay_q};
        AddrVersion: begin
          read_data   = {16'd0, VersionMajor, VersionMinor};
          write_error = 1'b1;
        end
        AddrRenameAge: read_data = 32'(rename_age_q);
        default: address_error = 1'b1;
      endcase
    end
  end

  assign apb_prdata_o  = read ? read_data : '0;
  assign apb_pready_o  = ready_q;
  assign apb_pslverr_o = access && (address_error || (apb_pwrite_i && write_error));

  // Write the configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_static_q <= 1'b0;
      replay_threshold_q <= ReplayThresholdReset;
      replay_decay_q <= ReplayDecayReset;
      rename_age_q <= RenameAgeReset;
      start_pc_q <= '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int resource = 0; resource < NumResources; resource++) begin
          shares_q[thread][resource] <= share_reset(resource_e'(resource));
        end
      end
    end else if (write && !address_error && !write_error) begin
      if (thread_hit && thread_offset == ThreadStartLo) begin
        start_pc_q[thread_sel][31:0] <= apb_pwdata_i;
      end
      if (thread_hit && thread_offset == ThreadStartHi) begin
        start_pc_q[thread_sel][63:32] <= apb_pwdata_i;
      end
      if (share_hit) begin
        shares_q[share_thread][share_resource] <= share_new;
      end
      if (!thread_hit && apb_paddr_i == AddrMode) begin
        mode_static_q <= apb_pwdata_i[0];
      end
      if (!thread_hit && apb_paddr_i == AddrReplayThreshold) begin
        replay_threshold_q <= apb_pwdata_i[15:0];
      end
      if (!thread_hit && apb_paddr_i == AddrReplayDecay) begin
        replay_decay_q <= apb_pwdata_i[15:0];
      end
      if (!thread_hit && apb_paddr_i == AddrRenameAge) begin
        rename_age_q <= apb_pwdata_i[RenameAgeW-1:0];
      end
    end
  end

  // Register the control pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thread_ctrl_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        thread_ctrl_q[thread] <= '0;
        thread_ctrl_q[thread].start_pc <= start_pc_q[thread];
        if (write && thread_hit && thread_offset == ThreadCtrl &&
            thread_sel == ThreadW'(thread)) begin
          thread_ctrl_q[thread].park  <= apb_pwdata_i[0];
          thread_ctrl_q[thread].wake  <= apb_pwdata_i[1];
          thread_ctrl_q[thread].kill  <= apb_pwdata_i[2];
          thread_ctrl_q[thread].start <= apb_pwdata_i[3];
        end
      end
    end
  end

  assign thread_ctrl_o = thread_ctrl_q;
  assign mode_static_o = mode_static_q;
  assign shares_o = shares_q;

  // Count retirements and issues of this cycle per thread
  logic [NumThreads-1:0][RetireCountW-1:0] retired_now;
  logic [NumThreads-1:0][ IssueCountW-1:0] issued_now;

  always_comb begin
    retired_now = '0;
    issued_now  = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int slot = 0; slot < NumRetireSlots; slot++) begin
        if (retire_i[slot].valid && !retire_i[slot].trap &&
            retire_i[slot].thread == ThreadW'(thread)) begin
          retired_now[thread] = retired_now[thread] + 1'b1;
        end
      end
      for (int port = 0; port < NumIssuePorts; port++) begin
        if (issue_i[port].valid && issue_i[port].uop.thread == ThreadW'(thread)) begin
          issued_now[thread] = issued_now[thread] + 1'b1;
        end
      end
    end
  end

  // Accumulate the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      issued_q  <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        retired_q[thread] <= retired_q[thread] + 32'(retired_now[thread]);
        issued_q[thread]  <= issued_q[thread] + 32'(issued_now[thread]);
      end
    end
  end

  assign retired_count_o = retired_q;
  assign issued_count_o = issued_q;
  assign replay_threshold_o = replay_threshold_q;
  assign replay_decay_o = replay_decay_q;
  assign rename_age_o = rename_age_q;

  `YSMT_ASSERT(ApbEnableWithSelect, apb_penable_i |-> apb_psel_i)
  `YSMT_ASSERT(ApbSetupThenAccess, (apb_psel_i && !apb_penable_i) |=> apb_psel_i && apb_penable_i)
  `YSMT_ASSERT(ApbErrorOnlyWhenReady, apb_pslverr_o |-> apb_pready_o)
  `YSMT_ASSERT_KNOWN(ControlKnown, thread_ctrl_q)

endmodule
