dv/unit/weights/tb_weights.sv
