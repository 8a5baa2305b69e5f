[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D YSMT_FORMAL -D YSMT_NUM_THREADS=2 -D YSMT_INT_SPARE=8 -D YSMT_FP_SPARE=8 ysmt_pkg.sv ysmt_free_list.sv ysmt_props_free_list.sv ysmt_free_list_formal.sv --top ysmt_free_list_formal -G IsFp=0
prep -top ysmt_free_list_formal

[files]
../rtl/ysmt_pkg.sv
../rtl/ysmt_assert.svh
../rtl/ysmt_free_list.sv
../dv/props/ysmt_props_free_list.sv
ysmt_free_list_formal.sv
