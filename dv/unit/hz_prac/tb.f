+incdir+dv/unit
dv/unit/hz_prac/tb_hz_prac.sv
