# the virtual clock of the port delays takes the latency of the clock tree at every later step
align_virtual_clocks -follow
