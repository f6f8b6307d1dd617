[options]
mode bmc
depth 5

[engines]
abc bmc3

[script]
read_slang -U SYNTHESIS -D WB_FORMAL_SMALL -D WB_ONE_THREAD -D WB_NO_FP --top fv_freelist_domain wb_pkg.sv wb_parity.sv wb_parity_chk.sv wb_freelist_pool.sv wb_freelist_masks.sv wb_freelist_shadow.sv wb_ram_1r1w.sv wb_regfile_macro.sv wb_clk_gate.sv wb_freelist_shadow_ram.sv wb_freelist_cmap.sv wb_freelist_domain.sv fv_freelist_domain.sv
prep -top fv_freelist_domain

[files]
../../rtl/wb_pkg.sv
../../rtl/wb_parity.sv
../../rtl/wb_parity_chk.sv
../../rtl/wb_freelist_pool.sv
../../rtl/wb_freelist_masks.sv
../../rtl/wb_freelist_shadow.sv
../../rtl/wb_ram_1r1w.sv
../../rtl/wb_regfile_macro.sv
../../rtl/wb_clk_gate.sv
../../rtl/wb_freelist_shadow_ram.sv
../../rtl/wb_freelist_cmap.sv
../../rtl/wb_freelist_domain.sv
fv_freelist_domain.sv
