+incdir+dv/unit
dv/unit/hz_dfi_if/tb_hz_dfi_if.sv
