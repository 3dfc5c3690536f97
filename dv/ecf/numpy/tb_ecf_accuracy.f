dv/ecf/numpy/tb_ecf_accuracy.sv
