// Selective replay unit

`include "ysmt_assert.svh"

module ysmt_replay
  import ysmt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue ports in S+1 and the micro-ops dropped there
    input issue_t [NumIssuePorts-1:0] issue_i,
    input logic   [NumIssuePorts-1:0] dropped_i,

    // Flush and load status
    input flush_t       [NumThreads-1:0] flush_i,
    input load_status_t                  load_status_i,

    // Throttle settings
    input logic [15:0] replay_threshold_i,
    input logic [15:0] replay_decay_i,

    // Poison of the load bus, the applied status and the select masks
    output poison_t                        load_poison_o,
    output replay_apply_t                  apply_o,
    output poison_t       [NumThreads-1:0] poison_mask_o,

    // Counters and throttle
    output logic [NumThreads-1:0][31:0] replayed_count_o,
    output logic [NumThreads-1:0]       throttled_o
);

  localparam int unsigned RecordStages = LoadStatusDelay;
  localparam int unsigned LevelW = 16;
  localparam int unsigned IssueCountW = LevelW + 1;
  localparam int unsigned PortCountW = $clog2(NumIssuePorts + 2);
  localparam logic [LevelW-1:0] LevelMax = '1;
  localparam logic [IssueCountW-1:0] IssueCountMax = '1;
  localparam int unsigned MarginW = PortCountW + 2;
  localparam int unsigned MarginMax = 2 ** (MarginW - 1) - 1;

  typedef struct packed {
    logic     presented;
    logic     live;
    thread_t  thread;
    seq_t     seq;
    rob_idx_t rob_idx;
    poison_t  poison;
  } record_t;

  poison_t cycle_bit_q;
  record_t [RecordStages-1:0] record_q;
  record_t [RecordStages-1:0] record_d;
  replay_apply_t apply_q;
  replay_apply_t apply_d;
  logic apply_live;
  logic apply_cancels;

  logic [NumThreads-1:0][31:0] replayed_q;
  logic [NumThreads-1:0][LevelW-1:0] level_q;
  logic [NumThreads-1:0][LevelW-1:0] level_d;
  logic [NumThreads-1:0][IssueCountW-1:0] issue_count_q;
  logic [NumThreads-1:0][IssueCountW-1:0] issue_count_d;
  logic [NumThreads-1:0] throttled_q;
  logic [NumThreads-1:0] throttled_d;
  logic [NumThreads-1:0][PortCountW-1:0] replays_now;
  logic [NumThreads-1:0][PortCountW-1:0] issues_now;

  // Count cycles modulo 3 as a rotating one-hot bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_bit_q <= PoisonW'(1);
    end else begin
      cycle_bit_q <= {cycle_bit_q[PoisonW-2:0], cycle_bit_q[PoisonW-1]};
    end
  end

  // The load bus of this cycle takes the bit of this cycle
  assign load_poison_o = cycle_bit_q;

  // Record the load presented in S+1 and follow it to S+4
  // In S+1 the count is two cycles short of the wakeup cycle, so rotate by two.
  always_comb begin
    record_d[0] = '{
        presented: issue_i[PortLoad].valid,
        live: issue_i[PortLoad].valid,
        thread: issue_i[PortLoad].uop.thread,
        seq: issue_i[PortLoad].uop.seq,
        rob_idx: issue_i[PortLoad].uop.rob_idx,
        poison: {cycle_bit_q[0], cycle_bit_q[PoisonW-1:1]}
    };
    for (int stage = 1; stage < RecordStages; stage++) begin
      record_d[stage] = record_q[stage-1];
      record_d[stage].live = record_q[stage-1].live &&
          !seq_killed(flush_i[record_q[stage-1].thread], record_q[stage-1].seq);
    end
  end

  // Register the status of a live load in S+4
  always_comb begin
    // The presented flag of the record is read by the protocol assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    record_t last;
    /* verilator lint_on UNUSEDSIGNAL */
    last = record_q[RecordStages-1];
    apply_d = '{
        valid: last.live && load_status_i.valid
            && !seq_killed(flush_i[last.thread], last.seq),
        thread: last.thread,
        seq: last.seq,
        rob_idx: last.rob_idx,
        status: load_status_i.status,
        poison: last.poison
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      apply_q  <= '0;
    end else begin
      record_q <= record_d;
      apply_q  <= apply_d;
    end
  end

  // Drop the status of a load flushed in S+5
  assign apply_live = apply_q.valid && !seq_killed(flush_i[apply_q.thread], apply_q.seq);

  always_comb begin
    apply_o = apply_q;
    apply_o.valid = apply_live;
  end

  // Mask the bit of a miss or conflict in every thread, and all bits of a throttled thread
  // The mask skips the flush check to stay off the select path. Only the cone of the
  // flushed load carries its bit, and the same flush kills that cone.
  assign apply_cancels = apply_q.valid && apply_q.status != LoadHit;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      poison_mask_o[thread] = {PoisonW{throttled_q[thread]}}
                            | ({PoisonW{apply_cancels}} & apply_q.poison);
    end
  end

  // Count replays and issues per thread
  always_comb begin
    replays_now = '0;
    issues_now  = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int port = 0; port < NumIssuePorts; port++) begin
        if (issue_i[port].uop.thread == thread_t'(thread)) begin
          replays_now[thread] = replays_now[thread] + PortCountW'(dropped_i[port]);
          issues_now[thread]  = issues_now[thread] + PortCountW'(issue_i[port].valid);
        end
      end
      if (apply_live && apply_q.status == LoadConflict && apply_q.thread == thread_t'(thread)) begin
        replays_now[thread] = replays_now[thread] + PortCountW'(1);
      end
    end
  end

  // Take the margins of the decay step and the throttle from registers
  // The port counts settle late, after the flush and cancel checks of the issue
  // registers, so only a compare of each count with a small margin follows them.
  typedef logic signed [MarginW-1:0] margin_t;
  typedef logic signed [IssueCountW+1:0] issue_diff_t;
  typedef logic signed [LevelW+1:0] level_diff_t;

  logic [IssueCountW-1:0] decay;
  margin_t [NumThreads-1:0] step_margin;
  margin_t [NumThreads-1:0] keep_margin;
  margin_t [NumThreads-1:0] down_margin;
  logic [NumThreads-1:0][LevelW-1:0] level_down;
  logic threshold_max;

  function automatic margin_t clamp_margin(logic signed [LevelW+2:0] difference);
    margin_t margin;
    if (difference < 0) begin
      margin = -margin_t'(1);
    end else if (difference > $signed((LevelW + 3)'(MarginMax))) begin
      margin = margin_t'(MarginMax);
    end else begin
      margin = margin_t'(difference);
    end
    return margin;
  endfunction

  assign decay = (replay_decay_i == '0) ? IssueCountW'(1) : IssueCountW'(replay_decay_i);
  assign threshold_max = replay_threshold_i == LevelMax;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      issue_diff_t issue_diff;
      level_diff_t keep_diff;
      level_diff_t down_diff;
      level_down[thread] = (level_q[thread] != '0) ? level_q[thread] - 1'b1 : level_q[thread];

      // A step needs more than decay - count - 1 issues
      issue_diff = issue_diff_t'(decay) - issue_diff_t'(issue_count_q[thread]) - issue_diff_t'(1);
      step_margin[thread] = clamp_margin((LevelW + 3)'(issue_diff));

      // The level passes the threshold with more than threshold - level replays
      keep_diff = level_diff_t'(replay_threshold_i) - level_diff_t'(level_q[thread]);
      down_diff = level_diff_t'(replay_threshold_i) - level_diff_t'(level_down[thread]);
      keep_margin[thread] = clamp_margin((LevelW + 3)'(keep_diff));
      down_margin[thread] = clamp_margin((LevelW + 3)'(down_diff));
    end
  end

  // Step the issue counter and the level with this cycle's counts
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic [IssueCountW:0] issue_sum;
      logic [LevelW:0] level_sum;
      logic step;
      step = margin_t'(issues_now[thread]) > step_margin[thread];
      issue_sum = (IssueCountW + 1)'(issue_count_q[thread]) + (IssueCountW + 1)'(issues_now[thread]);
      if (issue_sum > (IssueCountW + 1)'(IssueCountMax)) begin
        issue_sum = (IssueCountW + 1)'(IssueCountMax);
      end
      issue_count_d[thread] = step ? IssueCountW'(issue_sum - (IssueCountW + 1)'(decay))
                                   : IssueCountW'(issue_sum);
      level_sum = (LevelW + 1)'(step ? level_down[thread] : level_q[thread]) +
          (LevelW + 1)'(replays_now[thread]);
      level_d[thread] = level_sum[LevelW] ? LevelMax : level_sum[LevelW-1:0];

      // A saturated level equals the largest threshold and is not above it
      throttled_d[thread] = !threshold_max && margin_t'(replays_now[thread]) >
          (step ? down_margin[thread] : keep_margin[thread]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replayed_q <= '0;
      level_q <= '0;
      issue_count_q <= '0;
      throttled_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        replayed_q[thread] <= replayed_q[thread] + 32'(replays_now[thread]);
      end
      level_q <= level_d;
      issue_count_q <= issue_count_d;
      throttled_q <= throttled_d;
    end
  end

  assign replayed_count_o = replayed_q;
  assign throttled_o = throttled_q;

  // LSU protocol: a status comes for exactly the loads presented three cycles earlier
  `YSMT_ASSERT(StatusForEveryLoad,
               record_q[RecordStages-1].presented |-> load_status_i.valid)
  `YSMT_ASSERT(StatusHasLoad, load_status_i.valid |-> record_q[RecordStages-1].presented)
  `YSMT_ASSERT(StatusMatchesRecord,
               load_status_i.valid && record_q[RecordStages-1].presented |->
               load_status_i.thread == record_q[RecordStages-1].thread &&
               load_status_i.seq == record_q[RecordStages-1].seq)
  `YSMT_ASSERT(StatusKnown, load_status_i.valid |-> load_status_i.status inside
               {LoadHit, LoadMiss, LoadConflict})
  `YSMT_ASSERT(CycleBitOneHot, $onehot(cycle_bit_q))
  `YSMT_ASSERT(ApplyBitOneHot, apply_q.valid |-> $onehot(apply_q.poison))
  for (genvar port = 0; port < NumIssuePorts; port++) begin : gen_port_checks
    `YSMT_ASSERT(DroppedNotPresented, !(dropped_i[port] && issue_i[port].valid))
  end

  `YSMT_ASSERT_KNOWN(ApplyValidKnown, apply_q.valid)
  `YSMT_ASSERT_KNOWN(ThrottleKnown, throttled_q)

  if (PoisonW != LoadStatusDelay) begin : gen_poison_check
    $error("one poison bit is needed per cycle from the wakeup to the applied status");
  end

endmodule
