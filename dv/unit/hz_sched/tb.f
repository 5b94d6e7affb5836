+incdir+dv/unit
+incdir+dv/unit/hz_sched
dv/unit/hz_sched/tb_hz_sched.sv
