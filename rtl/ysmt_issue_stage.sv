// Issue registers

`include "ysmt_assert.svh"

module ysmt_issue_stage
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input issue_t        [NumIssuePorts-1:0] select_i,
    input poison_t       [NumIssuePorts-1:0] select_poison_i,
    input flush_t        [   NumThreads-1:0] flush_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the status and the bit of the applied load are used
    input replay_apply_t                     replay_apply_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output issue_t [NumIssuePorts-1:0] issue_o,
    output logic   [NumIssuePorts-1:0] dropped_o
);

  logic [NumIssuePorts-1:0] valid_q;
  poison_t [NumIssuePorts-1:0] poison_q;
  issue_uop_t [NumIssuePorts-1:0] uop_q;
  poison_t cancel_bit;
  logic [NumIssuePorts-1:0] live;
  logic [NumIssuePorts-1:0] cancelled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      poison_q <= '0;
    end else begin
      for (int port = 0; port < NumIssuePorts; port++) begin
        valid_q[port]  <= select_i[port].valid;
        poison_q[port] <= select_i[port].valid ? select_poison_i[port] : '0;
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

  // Find micro-ops carrying the bit of a miss or conflict applied now
  assign cancel_bit = (replay_apply_i.valid && replay_apply_i.status != LoadHit)
                    ? replay_apply_i.poison : '0;

  always_comb begin
    for (int port = 0; port < NumIssuePorts; port++) begin
      live[port] = valid_q[port] && !seq_killed(flush_i[uop_q[port].thread], uop_q[port].seq);
      cancelled[port] = |(poison_q[port] & cancel_bit);
    end
  end

  // Drop micro-ops flushed or cancelled while in the register
  always_comb begin
    for (int port = 0; port < NumIssuePorts; port++) begin
      issue_o[port].valid = live[port] && !cancelled[port];
      issue_o[port].uop = uop_q[port];
      if (port != int'(PortAluBr)) begin
        issue_o[port].uop.pc = '0;
        issue_o[port].uop.pred_npc = '0;
      end
      dropped_o[port] = live[port] && cancelled[port];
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
    `YSMT_ASSERT(NoCancelledIssue, issue_o[port].valid |-> (poison_q[port] & cancel_bit) == '0)
    `YSMT_ASSERT(OnlyAppliedBitHeld,
                 issue_o[port].valid |-> (poison_q[port] & ~(
                     replay_apply_i.valid ? replay_apply_i.poison : '0)) == '0)
    `YSMT_ASSERT_KNOWN(IssueValidKnown, issue_o[port].valid)
  end

endmodule
