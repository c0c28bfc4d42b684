# Mutant M02 against the decoder at queue depth four, proved by a sequential miter
[options]
mode prove

[engines]
# scorr merges the three copies of every triplicated register ahead of PDR
abc scorr; pdr

[script]
# The mutated sae_axil_queue.sv is written from its table row into src, and
# every source is read relative to src, three levels below this file
exec -expect-return 0 -- ../../mutant_copy.sh ../../../.. M02
read_slang -D SYNTHESIS ../../../../rtl/pkg/sae_pkg.sv ../../../axil/sae_clock_gate_model.sv ../../../../rtl/common/sae_tmr_reg.sv ../../../../rtl/axil/sae_axil_queue.sv ../../../../rtl/axil/sae_axil_decoder.sv --top sae_axil_decoder
rename sae_axil_decoder sae_mutant_gold
read_slang -D SYNTHESIS ../../../../rtl/pkg/sae_pkg.sv ../../../axil/sae_clock_gate_model.sv ../../../../rtl/common/sae_tmr_reg.sv sae_axil_queue.sv ../../../../rtl/axil/sae_axil_decoder.sv --top sae_axil_decoder
rename sae_axil_decoder sae_mutant_gate

# Exposing the registers puts the equality of the two states into the property,
# which PDR would otherwise have to learn bit by bit
expose -dff sae_mutant_gold sae_mutant_gate
miter -equiv -flatten sae_mutant_gold sae_mutant_gate sae_mutant_miter

read_slang -D FORMAL ../../../../rtl/pkg/sae_pkg.sv ../../sae_mutant_equiv.sv --top sae_mutant_equiv
prep -top sae_mutant_equiv
flatten

# Start from the state that the reset cycle leaves. sim cannot read $check cells.
chformal -lower
sim -clock clk -n 1 -w sae_mutant_equiv
