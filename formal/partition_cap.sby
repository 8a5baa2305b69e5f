[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D YSMT_NUM_THREADS=2 -D YSMT_INT_SPARE=8 -D YSMT_FP_SPARE=8 ysmt_pkg.sv ysmt_partition.sv partition_env.sv partition_cap.sv --top partition_cap
prep -top partition_cap

[files]
../rtl/ysmt_pkg.sv
../rtl/ysmt_assert.svh
../rtl/ysmt_partition.sv
partition_env.sv
partition_cap.sv
