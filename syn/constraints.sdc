# units are ps and fF, as in the asap7 libraries
set clock_period 2600
set clock_port [get_ports i_clk]
create_clock -name clk -period $clock_period $clock_port

set data_inputs [delete_from_list [all_inputs] $clock_port]

# neighbors launch from flops and capture into flops, and each keeps 30% of
# the cycle for its own logic and wire
set io_max [expr {0.30 * $clock_period}]

# fastest launch is a bare fast-corner clock-to-q (about 34 ps)
set input_min 30

# a capture flop of a neighbor needs up to 10 ps of hold at the fast corner
set output_min -10

# i_rst_n is synchronous and is timed like every other data input
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
