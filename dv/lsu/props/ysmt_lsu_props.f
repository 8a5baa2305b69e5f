dv/lsu/props/ysmt_lsu_props_alloc.sv
dv/lsu/props/ysmt_lsu_props_drain.sv
dv/lsu/props/ysmt_lsu_props_slot.sv
dv/lsu/props/ysmt_lsu_props_progress.sv
dv/lsu/props/ysmt_lsu_props_bind.sv
