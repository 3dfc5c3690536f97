# one clock, 360 MHz, times in picoseconds
set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# port budgets: the neighbours register their outputs and inputs, so each side gets a fifth of the period
set input_max [expr {$clock_period * 0.20}]
set input_min 20
set output_max [expr {$clock_period * 0.20}]
set output_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# the reset net is unbuffered before placement, so its recovery timing is left to the router's flow
set_input_delay -max $input_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_min -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
