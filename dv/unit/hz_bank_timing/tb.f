+incdir+dv/unit
dv/unit/hz_bank_timing/tb_hz_bank_timing_ref.sv
dv/unit/hz_bank_timing/tb_hz_bank_timing.sv
