+incdir+dv/unit
dv/ecf/unit/tb_correlator.sv
