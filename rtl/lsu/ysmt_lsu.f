+incdir+rtl
rtl/lsu/ysmt_lsu_pkg.sv
rtl/lsu/ysmt_lsu_alloc.sv
rtl/lsu/ysmt_lsu_load_queue.sv
rtl/lsu/ysmt_lsu_store_queue.sv
rtl/lsu/ysmt_lsu_load_pipe.sv
rtl/lsu/ysmt_lsu_store_pipe.sv
rtl/lsu/ysmt_lsu_drain.sv
rtl/lsu/ysmt_lsu.sv
