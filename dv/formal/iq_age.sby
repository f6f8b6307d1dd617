[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_iq_age wb_iq_age.sv fv_iq_age.sv
prep -top fv_iq_age

[files]
../../rtl/wb_iq_age.sv
fv_iq_age.sv
