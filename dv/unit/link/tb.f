dv/unit/link/tb_link_pkg.sv
dv/unit/link/tb_link.sv
