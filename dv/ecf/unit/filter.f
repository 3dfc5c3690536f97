+incdir+dv/ecf/unit
dv/ecf/unit/tb_filter.sv
