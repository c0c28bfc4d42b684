dv/unit/output/tb_output_model.sv
dv/unit/output/tb_output.sv
