dv/coverage/coverage.vlt
dv/coverage/sae_cov_points.sv
