+incdir+rtl
rtl/lsu/ysmt_lsu_pkg.sv
rtl/lsu/ysmt_lsu.sv
