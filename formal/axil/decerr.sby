# DECERR in queue position for unmapped and upper-bit addresses, both directions.
# The clock gates are read as the ungated stand-in of sae_clock_gate_model.sv.
# Unbounded proof by k-induction (smtbmc, yices), induction depth 6.
# Sources are read relative to the work folder's src directory, three levels
# below this file, so the run works from any directory.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D CHECK_DECERR ../../../../rtl/pkg/sae_pkg.sv ../../sae_clock_gate_model.sv ../../../../rtl/common/sae_tmr_reg.sv ../../../../rtl/axil/sae_axil_queue.sv ../../../../rtl/axil/sae_axil_decoder.sv ../../sae_axil_formal.sv --top sae_axil_formal
prep -top sae_axil_formal
