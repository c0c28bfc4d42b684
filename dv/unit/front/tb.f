dv/unit/front/front_model_pkg.sv
dv/unit/front/tb_front.sv
