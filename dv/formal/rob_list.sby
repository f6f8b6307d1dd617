[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D WB_ONE_THREAD -D WB_NO_FP -D WB_REDUCED --top fv_rob_list wb_pkg.sv wb_rob_list.sv fv_rob_list.sv
prep -top fv_rob_list

[files]
../../rtl/wb_pkg.sv
../../rtl/wb_rob_list.sv
fv_rob_list.sv
