[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D YSMT_NUM_THREADS=2 -D YSMT_INT_SPARE=8 -D YSMT_FP_SPARE=8 ysmt_pkg.sv ysmt_partition.sv partition_env.sv partition_minimum.sv --top partition_minimum
prep -top partition_minimum

[files]
../rtl/ysmt_pkg.sv
../rtl/ysmt_assert.svh
../rtl/ysmt_partition.sv
partition_env.sv
partition_minimum.sv
