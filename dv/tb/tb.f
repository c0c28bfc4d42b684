+incdir+dv/tb
dv/tb/sae_tb_pkg.sv
dv/tb/tb_top.sv
