[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --top fv_freelist_cmap wb_pkg.sv wb_parity.sv wb_parity_chk.sv wb_freelist_cmap.sv fv_freelist_cmap.sv
prep -top fv_freelist_cmap
chformal -remove c:u_cmap.a_walk_restores_oldest

[files]
../../rtl/wb_pkg.sv
../../rtl/wb_parity.sv
../../rtl/wb_parity_chk.sv
../../rtl/wb_freelist_cmap.sv
fv_freelist_cmap.sv
