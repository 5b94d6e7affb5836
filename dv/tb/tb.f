--timescale 1ps/1ps
+incdir+dv/tb
-f dv/models/tb_dram.f
dv/tb/tb_pkg.sv
dv/tb/tb_ref_model.sv
dv/tb/tb_ref_quota.sv
dv/tb/tb_ref_quota_grid.sv
dv/tb/tb_monitor.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_top.sv
