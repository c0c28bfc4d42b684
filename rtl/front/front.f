rtl/front/sae_calib.sv
rtl/front/sae_deskew_lane.sv
rtl/front/sae_deskew_control.sv
rtl/front/sae_deskew.sv
rtl/front/sae_quant.sv
