+incdir+dv/tb
dv/tb/sae_tb_pkg.sv
dv/axil/sae_axil_checker.sv
dv/tb/tb_top.sv
