dv/unit/control/tb_control_models.sv
dv/unit/control/tb_control.sv
