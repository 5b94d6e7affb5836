+incdir+dv/unit
dv/unit/hz_req_queue/tb_hz_req_queue.sv
