[tasks]
prove
reach
walk

[options]
prove: mode bmc
prove: depth 5
reach: mode cover
reach: depth 9
walk: mode cover
walk: depth 9

[engines]
smtbmc --nomem yices

[script]
~walk: read_slang -D SYNTHESIS -D YSMT_FORMAL -D YSMT_PROVE_REGS -D YSMT_NARROW_FRONT -D YSMT_FORMAL_ROWS=2 -D YSMT_ROB_ROWS=2 -D YSMT_NUM_THREADS=2 -D YSMT_INT_SPARE=8 -D YSMT_FP_SPARE=8 ysmt_pkg.sv ysmt_ram_1r1w.sv ysmt_free_list.sv ysmt_busy_table.sv ysmt_map_table.sv ysmt_checkpoint.sv ysmt_partition.sv ysmt_dispatch.sv ysmt_rename.sv ysmt_rename_dispatch.sv ysmt_rob.sv ysmt_rob_commit.sv ysmt_recovery.sv ysmt_retire.sv ysmt_commit_recovery.sv ysmt_props_regs.sv ysmt_props_retire.sv ysmt_core_formal.sv --top ysmt_core_formal
walk: read_slang -D SYNTHESIS -D YSMT_FORMAL -D YSMT_PROVE_REGS -D YSMT_NARROW_FRONT -D YSMT_REACH_WALK -D YSMT_FORMAL_ROWS=2 -D YSMT_ROB_ROWS=2 -D YSMT_NUM_THREADS=2 -D YSMT_INT_SPARE=8 -D YSMT_FP_SPARE=8 ysmt_pkg.sv ysmt_ram_1r1w.sv ysmt_free_list.sv ysmt_busy_table.sv ysmt_map_table.sv ysmt_checkpoint.sv ysmt_partition.sv ysmt_dispatch.sv ysmt_rename.sv ysmt_rename_dispatch.sv ysmt_rob.sv ysmt_rob_commit.sv ysmt_recovery.sv ysmt_retire.sv ysmt_commit_recovery.sv ysmt_props_regs.sv ysmt_props_retire.sv ysmt_core_formal.sv --top ysmt_core_formal
prep -top ysmt_core_formal
flatten
opt -full

[files]
../rtl/ysmt_pkg.sv
../rtl/ysmt_assert.svh
../rtl/ysmt_ram_1r1w.sv
../rtl/ysmt_free_list.sv
../rtl/ysmt_busy_table.sv
../rtl/ysmt_map_table.sv
../rtl/ysmt_checkpoint.sv
../rtl/ysmt_partition.sv
../rtl/ysmt_dispatch.sv
../rtl/ysmt_rename.sv
../rtl/ysmt_rename_dispatch.sv
../rtl/ysmt_rob.sv
../rtl/ysmt_rob_commit.sv
../rtl/ysmt_recovery.sv
../rtl/ysmt_retire.sv
../rtl/ysmt_commit_recovery.sv
../dv/props/ysmt_props_regs.sv
../dv/props/ysmt_props_retire.sv
ysmt_core_formal.sv
