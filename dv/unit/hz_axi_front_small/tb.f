+define+HZ_REDUCED
+incdir+dv/unit
dv/unit/hz_axi_front/tb_hz_axi_front.sv
dv/unit/hz_axi_front_small/tb_hz_axi_front_small.sv
