# Mutant M41 against the maintenance read word pick, proved by a combinational miter
[options]
mode prove

[engines]
abc pdr

[script]
# The mutated sae_weight_maint_pick.sv is written from its table row into src,
# and every source is read relative to src, three levels below this file
exec -expect-return 0 -- ../../mutant_copy.sh ../../../.. M41
read_slang -D SYNTHESIS ../../../../rtl/pkg/sae_pkg.sv ../../../../rtl/weights/sae_weight_pkg.sv ../../../../rtl/weights/sae_weight_maint_pick.sv --top sae_weight_maint_pick
rename sae_weight_maint_pick sae_mutant_gold
read_slang -D SYNTHESIS ../../../../rtl/pkg/sae_pkg.sv ../../../../rtl/weights/sae_weight_pkg.sv sae_weight_maint_pick.sv --top sae_weight_maint_pick
rename sae_weight_maint_pick sae_mutant_gate

# The pick has no state, so the miter's one assertion covers every output
miter -equiv -flatten -make_assert sae_mutant_gold sae_mutant_gate sae_mutant_miter
hierarchy -top sae_mutant_miter
