rtl/control/sae_control_counter.sv
rtl/control/sae_timing.sv
rtl/control/sae_trigger.sv
rtl/control/sae_clock_ctrl.sv
