+incdir+dv/unit
-f dv/models/tb_dram.f
dv/unit/tb_dram/tb_tb_dram.sv
