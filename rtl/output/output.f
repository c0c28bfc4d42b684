rtl/output/sae_sort8.sv
rtl/output/sae_top_merge.sv
rtl/output/sae_zero_sup.sv
rtl/output/sae_bypass_input.sv
rtl/output/sae_bypass_booking.sv
rtl/output/sae_bypass.sv
rtl/output/sae_formatter.sv
