// Issue registers

`include "ysmt_assert.svh"

module ysmt_issue_stage
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input issue_t [NumIssuePorts-1:0] select_i,
    input flush_t [   NumThreads-1:0] flush_i,

    output issue_t [NumIssuePorts-1:0] issue_o
);

  logic [NumIssuePorts-1:0] valid_q;
  issue_uop_t [NumIssuePorts-1:0] uop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int port = 0; port < NumIssuePorts; port++) begin
        valid_q[port] <= select_i[port].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumIssuePorts; port++) begin
      if (select_i[port].valid) begin
        uop_q[port] <= select_i[port].uop;
      end
    end
  end

  // Drop micro-ops flushed while in the register
  always_comb begin
    for (int port = 0; port < NumIssuePorts; port++) begin
      issue_o[port].valid = valid_q[port] &&
          !seq_killed(flush_i[uop_q[port].thread], uop_q[port].seq);
      issue_o[port].uop = uop_q[port];
      if (port != int'(PortAluBr)) begin
        issue_o[port].uop.pc = '0;
        issue_o[port].uop.pred_npc = '0;
      end
    end
  end

  for (genvar port = 0; port < NumIssuePorts; port++) begin : gen_port_checks
    `YSMT_ASSERT(NoKilledIssue,
                 issue_o[port].valid |-> !seq_killed(
                     flush_i[issue_o[port].uop.thread], issue_o[port].uop.seq
                 ))
    `YSMT_ASSERT(SelectedWasLive,
                 select_i[port].valid |-> !seq_killed(
                     flush_i[select_i[port].uop.thread], select_i[port].uop.seq
                 ))
    `YSMT_ASSERT_KNOWN(IssueValidKnown, issue_o[port].valid)
  end

endmodule
