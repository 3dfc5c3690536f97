# one clock, 360 MHz, times in picoseconds
set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays count from the clock at the neighbours' registers, so they are set on a virtual clock of the
# same period. Layout gives it the latency of the clock tree, without which every input would need hold
# buffers for the whole insertion delay.
create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_port}]

# port budgets: the neighbours register their outputs and inputs, so each side gets a fifth of the period
set input_max [expr {$clock_period * 0.20}]
set input_min 20
set output_max [expr {$clock_period * 0.20}]
set output_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -max $input_max -clock clk_port $data_inputs
set_input_delay -min $input_min -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]

# reset release
set_input_delay -max $input_max -clock clk_port [get_ports rst_ni]
set_input_delay -min $input_min -clock clk_port [get_ports rst_ni]

# The reset net has no buffers until placement, so only data pins are timed before it. Layout takes this
# exception back once the net is buffered, and recovery and removal at the flops are timed from then on.
set_false_path -from [get_ports rst_ni]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
