+incdir+rtl
rtl/ysmt_pkg.sv
rtl/ysmt_ram_1r1w.sv
rtl/ysmt_free_list.sv
rtl/ysmt_busy_table.sv
rtl/ysmt_map_table.sv
rtl/ysmt_checkpoint.sv
rtl/ysmt_partition.sv
rtl/ysmt_dispatch.sv
rtl/ysmt_rename.sv
rtl/ysmt_rename_dispatch.sv
rtl/ysmt_rob.sv
rtl/ysmt_rob_commit.sv
rtl/ysmt_recovery.sv
rtl/ysmt_retire.sv
rtl/ysmt_commit_recovery.sv
rtl/ysmt_select.sv
rtl/ysmt_issue_queue.sv
rtl/ysmt_wakeup.sv
rtl/ysmt_issue_stage.sv
rtl/ysmt_replay.sv
rtl/ysmt_schedule.sv
rtl/ysmt_regs.sv
rtl/ysmt_engine.sv
