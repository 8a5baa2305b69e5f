// Schedule property checkers bound into the engine

bind ysmt_issue_queue ysmt_props_issue_queue #(
    .Entries (Entries),
    .NumPorts(NumPorts)
) u_props_issue_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slot_here_i   (slot_here),
    .slot_target_i (slot_target),
    .valid_i       (valid_q),
    .valid_next_i  (valid_d),
    .issued_i      (issued_q),
    .ready1_i      (ready1_q),
    .ready2_i      (ready2_q),
    .cancel1_i     (cancel1),
    .cancel2_i     (cancel2),
    .write_i       (write),
    .kill_i        (kill),
    .entry_cancel_i(entry_cancel),
    .load_retry_i  (load_retry),
    .entry_uop_i   (entry_uop),
    .grant_i       (grant),
    .select_i      (select_o)
);

bind ysmt_select ysmt_props_select #(
    .Entries(Entries)
) u_props_select (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .oldest_i   (oldest),
    .grant_i    (grant_o),
    .candidate_i(candidate),
    .winner_i   (winner)
);

// Leave out the cone checker of a queue that runs at gate level, because it probes the
// queue's grants
`ifndef YSMT_GATE_IQ0
bind ysmt_schedule ysmt_props_cone #(
    .Entries (Iq0Entries),
    .NumPorts(2)
) u_props_cone_iq0 (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_iq0.grant),
    .entry_cancel_i(u_iq0.entry_cancel),
    .issue_valid_i ({issue_o[PortAluBr].valid, issue_o[PortAlu0].valid}),
    .dropped_i     (dropped[PortAluBr:PortAlu0])
);
`endif

`ifndef YSMT_GATE_IQ1
bind ysmt_schedule ysmt_props_cone #(
    .Entries (Iq1Entries),
    .NumPorts(2)
) u_props_cone_iq1 (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_iq1.grant),
    .entry_cancel_i(u_iq1.entry_cancel),
    .issue_valid_i ({issue_o[PortMdu].valid, issue_o[PortAlu1].valid}),
    .dropped_i     (dropped[PortMdu:PortAlu1])
);
`endif

`ifndef YSMT_GATE_MQ
bind ysmt_schedule ysmt_props_cone #(
    .Entries (MqEntries),
    .NumPorts(2)
) u_props_cone_mq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_mq.grant),
    .entry_cancel_i(u_mq.entry_cancel),
    .issue_valid_i ({issue_o[PortStore].valid, issue_o[PortLoad].valid}),
    .dropped_i     (dropped[PortStore:PortLoad])
);
`endif

`ifndef YSMT_GATE_FQ
bind ysmt_schedule ysmt_props_cone #(
    .Entries (FqEntries),
    .NumPorts(1)
) u_props_cone_fq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (u_fq.grant),
    .entry_cancel_i(u_fq.entry_cancel),
    .issue_valid_i (issue_o[PortFp].valid),
    .dropped_i     (dropped[PortFp])
);
`endif
