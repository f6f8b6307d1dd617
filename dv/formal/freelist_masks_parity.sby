[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D WB_ONE_THREAD -D WB_NO_FP -D WB_REDUCED -G PARITY=1 --top fv_freelist_masks wb_pkg.sv wb_freelist_masks.sv fv_freelist_masks.sv
prep -top fv_freelist_masks

[files]
../../rtl/wb_pkg.sv
../../rtl/wb_freelist_masks.sv
fv_freelist_masks.sv
