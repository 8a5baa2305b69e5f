// Cover points of the engine test plan

module ysmt_tb_cover
  import ysmt_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input redirect_t    [    NumThreads-1:0]   redirect_i,
    input issue_t       [ NumIssuePorts-1:0]   issue_i,
    input cpl_t         [   NumCplPorts-1:0]   cpl_i,
    input load_status_t                        load_status_i,
    input flush_t       [    NumThreads-1:0]   flush_i,
    input retire_t      [NumRetireSlots-1:0]   retire_i,
    input thread_status_t [  NumThreads-1:0]   status_i
);

  localparam int unsigned KillWindow = LoadStatusDelay + 1;
  localparam int unsigned MispredictWindow = 64;

  // A flush kills seq when seq is at or younger than its boundary
  function automatic logic kills(flush_t flush, seq_t seq);
    return flush.valid && seq_t'(seq - flush.boundary) < seq_t'(RobEntries);
  endfunction

  // Internal events of rename and recovery
  logic mispredict_take;
  thread_t branch_thread;
  seq_t branch_seq;
  logic branch_has_cp;
  logic walker_busy;
  logic r1_valid;
  thread_t r1_thread;
  logic r2_valid;
  thread_t r2_thread;

  assign mispredict_take = ysmt_tb_top.u_engine.u_commit_recovery.u_recovery.mispredict_take;
  assign branch_thread = ysmt_tb_top.u_engine.u_commit_recovery.u_recovery.branch_thread;
  assign branch_seq = ysmt_tb_top.u_engine.u_commit_recovery.u_recovery.branch_seq;
  assign branch_has_cp = ysmt_tb_top.u_engine.u_commit_recovery.u_recovery.branch_has_cp_i;
  assign walker_busy = |ysmt_tb_top.u_engine.u_commit_recovery.u_recovery.walk_pending_q;
  assign r1_valid = ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.r1_valid_o;
  assign r1_thread = ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.r1_thread_o;
  assign r2_valid = ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.r2_valid_q;
  assign r2_thread = ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.r2_thread_q;

  // Port events per cycle
  logic [NumThreads-1:0] store_commit_thread;
  logic [NumThreads-1:0] store_commit_q;
  logic [NumThreads-1:0] flush_all;
  logic [NumThreads-1:0] commit_thread;
  logic cpl_flushed;
  logic any_issue;
  logic any_rob;

  always_comb begin
    store_commit_thread = '0;
    commit_thread = '0;
    for (int slot = 0; slot < NumRetireSlots; slot++) begin
      if (retire_i[slot].valid) begin
        commit_thread[retire_i[slot].thread] = 1'b1;
        if (retire_i[slot].store) store_commit_thread[retire_i[slot].thread] = 1'b1;
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      flush_all[thread] = flush_i[thread].valid && flush_i[thread].all;
    end
    cpl_flushed = 1'b0;
    for (int port = 0; port < NumCplPorts; port++) begin
      if (cpl_i[port].valid && kills(flush_i[cpl_i[port].thread], cpl_i[port].seq)) begin
        cpl_flushed = 1'b1;
      end
    end
    any_issue = 1'b0;
    for (int port = 0; port < NumIssuePorts; port++) any_issue |= issue_i[port].valid;
    any_rob = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) any_rob |= status_i[thread].rob_count != '0;
  end

  // A load status is for a killed load when a flush of its thread covered it since issue
  flush_t [KillWindow-1:0][NumThreads-1:0] flush_history_q;
  logic status_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_history_q <= '0;
      store_commit_q <= '0;
    end else begin
      flush_history_q <= {flush_history_q[KillWindow-2:0], flush_i};
      store_commit_q <= store_commit_thread;
    end
  end

  always_comb begin
    status_killed = 1'b0;
    if (load_status_i.valid) begin
      status_killed = kills(flush_i[load_status_i.thread], load_status_i.seq);
      for (int age = 0; age < KillWindow; age++) begin
        status_killed |= kills(flush_history_q[age][load_status_i.thread], load_status_i.seq);
      end
    end
  end

  // Track the last mispredict of each thread, to see an older one resolve second
  logic [NumThreads-1:0] last_valid_q;
  seq_t [NumThreads-1:0] last_seq_q;
  logic [NumThreads-1:0][$clog2(MispredictWindow+1)-1:0] last_age_q;
  logic older_second;

  assign older_second = mispredict_take && last_valid_q[branch_thread] &&
      seq_t'(last_seq_q[branch_thread] - branch_seq) != '0 &&
      seq_t'(last_seq_q[branch_thread] - branch_seq) < seq_t'(RobEntries);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
      last_seq_q <= '0;
      last_age_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (mispredict_take && branch_thread == thread_t'(thread)) begin
          last_valid_q[thread] <= 1'b1;
          last_seq_q[thread] <= branch_seq;
          last_age_q[thread] <= '0;
        end else if (flush_i[thread].valid && flush_i[thread].all ||
                     32'(last_age_q[thread]) == MispredictWindow) begin
          last_valid_q[thread] <= 1'b0;
        end else begin
          last_age_q[thread] <= last_age_q[thread] + 1'b1;
        end
      end
    end
  end

  // Limit that cut the R1 group, checked at the first present micro-op left out
  typedef enum int unsigned {
    CutRob,
    CutIntRegs,
    CutFpRegs,
    CutStore,
    CutIq0,
    CutIq1,
    CutMq,
    CutFq,
    CutBranch,
    CutSerialize,
    NumCuts
  } cut_e;

  logic [NumCuts-1:0] cut;

  always_comb begin
    int unsigned slot;
    int unsigned int_sum;
    int unsigned fp_sum;
    int unsigned store_sum;
    int unsigned branch_sum;
    int unsigned queue_sum[NumQueues];
    cut = '0;
    slot = 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.accept_count);
    if (slot < Width && ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.present[slot]) begin
      int_sum = 0;
      fp_sum = 0;
      store_sum = 0;
      branch_sum = 0;
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) queue_sum[queue_id] = 0;
      for (int index = 0; index <= slot; index++) begin
        int_sum += 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.need[index].int_dst);
        fp_sum += 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.need[index].fp_dst);
        store_sum += 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.need[index].store);
        branch_sum += 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.need[index].branch);
        for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
          queue_sum[queue_id] += 32'(
              ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.need[index].queue_entries[queue_id]);
        end
      end
      cut[CutRob] = slot + 1 > 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.allow.rob);
      cut[CutIntRegs] = int_sum >
          32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.allow.int_regs);
      cut[CutFpRegs] = fp_sum > 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.allow.fp_regs);
      cut[CutStore] = store_sum > 32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.allow.store);
      for (int queue_id = 0; queue_id < NumQueues; queue_id++) begin
        cut[CutIq0+queue_id] = queue_sum[queue_id] >
            32'(ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.allow.queue_entries[queue_id]);
      end
      cut[CutBranch] = branch_sum > 1;
      cut[CutSerialize] = slot > 0 &&
          (ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.need[slot].serialize ||
           ysmt_tb_top.u_engine.u_rename_dispatch.u_dispatch.need[0].serialize);
    end
  end

  // Registers in flight against the pool, summed from the status port
  int unsigned int_total;

  always_comb begin
    int_total = 0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      int_total += 32'(status_i[thread].int_regs);
    end
  end

  // Cap events counted by the share block
  longint int_cap_hits;
  longint fp_cap_hits;
  longint above_cap;

  always_comb begin
    int_cap_hits = 0;
    fp_cap_hits = 0;
    above_cap = 0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      int_cap_hits += ysmt_tb_top.u_share.cap_hits[thread][ResIntReg];
      fp_cap_hits += ysmt_tb_top.u_share.cap_hits[thread][ResFpReg];
      for (int resource = 0; resource < NumResources; resource++) begin
        above_cap += ysmt_tb_top.u_share.above_cap[thread][resource];
      end
    end
  end

  // Divide select of the second IQ1 port and the MDU issue port
  logic divide_selected;
  logic multiply_presented;

  assign divide_selected = ysmt_tb_top.u_engine.u_schedule.u_iq1.select_o[1].valid &&
      ysmt_tb_top.u_engine.u_schedule.u_iq1.select_o[1].uop.uop_class == UopDiv;
  assign multiply_presented = issue_i[PortMdu].valid && issue_i[PortMdu].uop.uop_class == UopMul;

  // Recovery
  mispredict_r1_r2: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mispredict_take && r1_valid && r1_thread == branch_thread && r2_valid &&
      r2_thread == branch_thread);
  mispredict_no_checkpoint_walker_idle: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mispredict_take && !branch_has_cp && !walker_busy);
  mispredict_no_checkpoint_walker_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mispredict_take && !branch_has_cp && walker_busy);
  full_flush_after_store_commit: cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(flush_all & store_commit_q));
  completion_and_flush: cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_flushed);
  load_status_killed: cover property (@(posedge clk_i) disable iff (!rst_ni) status_killed);
  commit_and_mispredict: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mispredict_take && commit_thread[branch_thread]);
  mispredict_older_second: cover property (@(posedge clk_i) disable iff (!rst_ni) older_second);

  // Group cut by each limit
  cut_rob: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutRob]);
  cut_int_regs: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutIntRegs]);
  cut_fp_regs: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutFpRegs]);
  cut_store_credits: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutStore]);
  cut_iq0: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutIq0]);
  cut_iq1: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutIq1]);
  cut_mq: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutMq]);
  cut_fq: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutFq]);
  cut_second_branch: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutBranch]);
  cut_serialize: cover property (@(posedge clk_i) disable iff (!rst_ni) cut[CutSerialize]);

  // Registers at the cap and at the pool
  int_regs_at_cap: cover property (@(posedge clk_i) disable iff (!rst_ni)
      int_cap_hits > $past(int_cap_hits));
  fp_regs_at_cap: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fp_cap_hits > $past(fp_cap_hits));
  int_pool_full: cover property (@(posedge clk_i) disable iff (!rst_ni) int_total == IntSpare);

  // Execution
  divide_beside_multiply: cover property (@(posedge clk_i) disable iff (!rst_ni)
      divide_selected && multiply_presented);

  // Redirect kinds
  redirect_mispredict: cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_kind_seen(RedirectMispredict));
  redirect_trap: cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_kind_seen(RedirectTrap));
  redirect_refetch: cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_kind_seen(RedirectRefetch));
  redirect_stop: cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_kind_seen(RedirectStop));
  redirect_resume: cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_kind_seen(RedirectResume));

  // Reset with micro-ops in every stage
  logic full_pipeline;
  logic full_pipeline_q = 1'b0;

  assign full_pipeline = r1_valid && r2_valid && any_issue && any_rob;

  always_ff @(posedge clk_i) full_pipeline_q <= full_pipeline && rst_ni;

  reset_full_pipeline: cover property (@(posedge clk_i) !rst_ni && full_pipeline_q);

  // Share block events
  share_lent_wake: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ysmt_tb_top.u_share.lent_wakes > $past(ysmt_tb_top.u_share.lent_wakes));
  share_double_flush_last_reg: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ysmt_tb_top.u_share.double_flush_last_reg >
      $past(ysmt_tb_top.u_share.double_flush_last_reg));
  share_checkpoint_exhaustion: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ysmt_tb_top.u_share.checkpoint_full_branches >
      $past(ysmt_tb_top.u_share.checkpoint_full_branches));
  share_miss_throttle: cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(status_miss_throttled()));
  share_above_lowered_cap: cover property (@(posedge clk_i) disable iff (!rst_ni)
      above_cap > $past(above_cap));
  share_age_write_aged: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ysmt_tb_top.u_share.age_write_aged > $past(ysmt_tb_top.u_share.age_write_aged));
  share_static_aged: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ysmt_tb_top.u_share.static_aged > $past(ysmt_tb_top.u_share.static_aged));
  static_drained_switch: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ysmt_tb_top.drained_switches > $past(ysmt_tb_top.drained_switches));

  // Thread control written in one access, and the flush of a full window
  localparam int unsigned ResumeWindow = 32;

  logic [NumThreads-1:0][$clog2(ResumeWindow+1)-1:0] since_stop_q;
  logic [NumThreads-1:0] stop_recent;
  logic [NumThreads-1:0] resumed_idle_q;
  logic [NumThreads-1:0] stop_resumed;
  logic [NumThreads-1:0] resumed_parked;
  logic [NumThreads-1:0] full_window_trap;
  logic [NumThreads-1:0] full_window_stop;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      stop_recent[thread] = 32'(since_stop_q[thread]) < ResumeWindow;
      stop_resumed[thread] = redirect_i[thread].valid &&
          redirect_i[thread].kind == RedirectResume && stop_recent[thread];
      resumed_parked[thread] = resumed_idle_q[thread] && status_i[thread].state == ThreadParked;
      full_window_trap[thread] = flush_all[thread] && redirect_i[thread].kind == RedirectTrap &&
          32'(status_i[thread].rob_count) == RobEntries;
      full_window_stop[thread] = flush_all[thread] && redirect_i[thread].kind == RedirectStop &&
          32'(status_i[thread].rob_count) == RobEntries;
    end
  end

  // Count the cycles since each thread's stop, and see whether a resumed thread took anything
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) since_stop_q[thread] <= ResumeWindow;
      resumed_idle_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (flush_all[thread] && redirect_i[thread].kind == RedirectStop) begin
          since_stop_q[thread] <= '0;
        end else if (stop_recent[thread]) begin
          since_stop_q[thread] <= since_stop_q[thread] + 1'b1;
        end
        if (redirect_i[thread].valid && redirect_i[thread].kind == RedirectResume) begin
          resumed_idle_q[thread] <= 1'b1;
        end else if (ysmt_tb_top.fe_accept[thread] != '0 || flush_i[thread].valid) begin
          resumed_idle_q[thread] <= 1'b0;
        end
      end
    end
  end

  resume_after_stop: cover property (@(posedge clk_i) disable iff (!rst_ni) |stop_resumed);
  resume_parked: cover property (@(posedge clk_i) disable iff (!rst_ni) |resumed_parked);
  full_window_interrupt: cover property (@(posedge clk_i) disable iff (!rst_ni) |full_window_trap);
  full_window_kill: cover property (@(posedge clk_i) disable iff (!rst_ni) |full_window_stop);

  function automatic logic redirect_kind_seen(redirect_kind_e kind);
    logic seen;
    seen = 1'b0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      seen |= redirect_i[thread].valid && redirect_i[thread].kind == kind;
    end
    return seen;
  endfunction

  function automatic logic [NumThreads-1:0] status_miss_throttled();
    for (int thread = 0; thread < NumThreads; thread++) begin
      status_miss_throttled[thread] = status_i[thread].miss_throttled;
    end
  endfunction

endmodule
