dv/axil/sae_axil_checker.sv
dv/unit/axil/tb_axil.sv
