# Reachability of the checked events. Bounded cover, depth 14.
# The clock gates are read as the ungated stand-in of sae_clock_gate_model.sv.
[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D CHECK_DECERR ../../../../rtl/pkg/sae_pkg.sv ../../sae_clock_gate_model.sv ../../../../rtl/common/sae_tmr_reg.sv ../../../../rtl/axil/sae_axil_queue.sv ../../../../rtl/axil/sae_axil_decoder.sv ../../sae_axil_formal.sv --top sae_axil_formal
prep -top sae_axil_formal
