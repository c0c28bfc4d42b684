dv/unit/encoder/tb_encoder_model.sv
dv/unit/encoder/tb_encoder.sv
