[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D YSMT_FORMAL -D YSMT_LSU_NUM_THREADS=2 -D YSMT_LSU_LQ_ENTRIES=2 -D YSMT_LSU_SQ_ENTRIES=2 ysmt_lsu_pkg.sv ysmt_lsu_alloc.sv ysmt_lsu_props_alloc.sv ysmt_lsu_alloc_formal.sv --top ysmt_lsu_alloc_formal
prep -top ysmt_lsu_alloc_formal

[files]
../rtl/lsu/ysmt_lsu_pkg.sv
../rtl/ysmt_assert.svh
../rtl/lsu/ysmt_lsu_alloc.sv
../dv/lsu/props/ysmt_lsu_props_alloc.sv
lsu/ysmt_lsu_alloc_formal.sv
