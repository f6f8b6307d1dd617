+incdir+dv/tb
dv/tb/wb_tb_pkg.sv
dv/tb/wb_rv_pkg.sv
dv/tb/tb_frontend.sv
dv/tb/tb_cluster.sv
dv/tb/tb_issue_check.sv
dv/tb/tb_lsu.sv
dv/tb/tb_trap.sv
dv/tb/tb_store_check.sv
dv/tb/tb_apb.sv
dv/tb/tb_flip.sv
dv/tb/tb_top.sv
dv/tb/tb_dpi.cpp
