rtl/link/sae_link_lane.sv
rtl/link/sae_link_align.sv
rtl/link/sae_link_regs.sv
rtl/link/sae_link_rx.sv
