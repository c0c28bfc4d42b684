dv/unit/axil/tb_axil.sv
