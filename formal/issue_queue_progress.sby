[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D YSMT_NUM_THREADS=2 -D YSMT_INT_SPARE=8 -D YSMT_FP_SPARE=8 ysmt_pkg.sv ysmt_select.sv ysmt_issue_queue.sv ysmt_issue_stage.sv ysmt_replay.sv schedule_env.sv issue_queue_progress.sv --top issue_queue_progress
prep -top issue_queue_progress

[files]
../rtl/ysmt_pkg.sv
../rtl/ysmt_assert.svh
../rtl/ysmt_select.sv
../rtl/ysmt_issue_queue.sv
../rtl/ysmt_issue_stage.sv
../rtl/ysmt_replay.sv
schedule_env.sv
issue_queue_progress.sv
