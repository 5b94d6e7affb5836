+incdir+dv/unit
dv/unit/hz_axi_front/tb_hz_axi_front.sv
