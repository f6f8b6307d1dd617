rtl/wb_pkg.sv
rtl/wb_parity.sv
rtl/wb_parity_chk.sv
rtl/wb_ram_1r1w.sv
rtl/wb_regfile_macro.sv
rtl/wb_clk_gate.sv
rtl/wb_dispatch.sv
rtl/wb_rat.sv
rtl/wb_freelist.sv
rtl/wb_rob.sv
rtl/wb_iq_int.sv
rtl/wb_commit.sv
rtl/wb_recover.sv
rtl/wb_ras.sv
rtl/wb_top.sv
