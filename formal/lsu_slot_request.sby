[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D YSMT_FORMAL -D YSMT_LSU_NUM_THREADS=2 -D YSMT_LSU_LQ_ENTRIES=4 -D YSMT_LSU_SQ_ENTRIES=4 ysmt_lsu_pkg.sv ysmt_lsu_load_queue.sv ysmt_lsu_props_slot.sv ysmt_lsu_slot_formal.sv --top ysmt_lsu_slot_formal
prep -top ysmt_lsu_slot_formal

[files]
../rtl/lsu/ysmt_lsu_pkg.sv
../rtl/ysmt_assert.svh
../rtl/lsu/ysmt_lsu_load_queue.sv
../dv/lsu/props/ysmt_lsu_props_slot.sv
lsu/ysmt_lsu_slot_formal.sv
