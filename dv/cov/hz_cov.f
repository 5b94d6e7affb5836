dv/cov/hz_cov_points.sv
dv/cov/hz_cov_bind.sv
