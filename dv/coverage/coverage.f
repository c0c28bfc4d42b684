dv/coverage/sae_cov_points.sv
