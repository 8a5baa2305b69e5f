dv/props/ysmt_props_free_list.sv
dv/props/ysmt_props_regs.sv
dv/props/ysmt_props_retire.sv
dv/props/ysmt_props_bind.sv
dv/props/ysmt_props_issue_queue.sv
dv/props/ysmt_props_cone.sv
dv/props/ysmt_props_select.sv
dv/props/ysmt_props_partition.sv
dv/props/ysmt_props_schedule_bind.sv
