+incdir+dv/das/unit
dv/das/unit/tb_das_lane.sv
