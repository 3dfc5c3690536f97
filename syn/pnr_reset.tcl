# The reset net is buffered during placement, so from clock tree synthesis on its recovery and removal at
# the flops are timed like any other path.
unset_path_exceptions -from [get_ports rst_ni]
