`verilator_config
// State that the upset tests write through VPI
public_flat_rw -module "sae_tmr_reg" -var "copy*"
public_flat_rw -module "sae_reset_sync" -var "stage*"
public_flat_rw -module "sae_clock_gate" -var "en_latch*"
public_flat_rw -module "sae_regfile" -var "word_q"
