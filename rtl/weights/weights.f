rtl/weights/sae_weight_pkg.sv
rtl/weights/sae_weight_bank_slice.sv
rtl/weights/sae_weight_bank_decode.sv
rtl/weights/sae_weight_maint_pick.sv
rtl/weights/sae_weight_bank.sv
rtl/weights/sae_weight_swap.sv
rtl/weights/sae_weight_init.sv
rtl/weights/sae_weight_port_ctrl.sv
rtl/weights/sae_weight_port_slice.sv
rtl/weights/sae_weight_array_port.sv
rtl/weights/sae_weight_scrub_pacing.sv
rtl/weights/sae_weight_scrubber.sv
rtl/weights/sae_weight_maint_stage.sv
rtl/weights/sae_weight_maintenance.sv
rtl/weights/sae_weight_counters.sv
rtl/weights/sae_weight_csr_queue.sv
rtl/weights/sae_weight_csr.sv
rtl/weights/sae_weight_store.sv
