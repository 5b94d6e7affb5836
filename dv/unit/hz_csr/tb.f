+incdir+dv/unit
dv/unit/hz_csr/tb_hz_csr.sv
