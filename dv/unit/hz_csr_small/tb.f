+define+HZ_REDUCED
+incdir+dv/unit
dv/unit/hz_csr/tb_hz_csr.sv
dv/unit/hz_csr_small/tb_hz_csr_small.sv
