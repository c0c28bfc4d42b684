rtl/pkg/sae_pkg.sv
rtl/common/sae_secded_pkg.sv
rtl/common/sae_tmr_reg.sv
rtl/common/sae_reset_sync.sv
rtl/common/sae_clock_gate.sv
rtl/common/sae_unit_gate.sv
rtl/common/sae_gated_reg.sv
rtl/common/sae_regfile.sv
rtl/common/sae_secded_enc.sv
rtl/common/sae_secded_dec.sv
rtl/common/sae_crc16.sv
rtl/common/sae_csr_slave.sv
