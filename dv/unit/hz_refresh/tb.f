+incdir+dv/unit
dv/unit/hz_refresh/tb_hz_refresh.sv
