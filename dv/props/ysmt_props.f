dv/props/ysmt_props_free_list.sv
dv/props/ysmt_props_regs.sv
dv/props/ysmt_props_retire.sv
dv/props/ysmt_props_bind.sv
