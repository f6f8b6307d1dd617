[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D WB_ONE_THREAD -D WB_NO_FP -D WB_REDUCED --top fv_freelist_pool wb_pkg.sv wb_parity.sv wb_parity_chk.sv wb_freelist_pool.sv fv_freelist_pool.sv
prep -top fv_freelist_pool
chformal -remove c:p_alloc_owned c:p_one_owner

[files]
../../rtl/wb_pkg.sv
../../rtl/wb_parity.sv
../../rtl/wb_parity_chk.sv
../../rtl/wb_freelist_pool.sv
fv_freelist_pool.sv
