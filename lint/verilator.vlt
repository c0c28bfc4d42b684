`verilator_config
// Package constants and helpers serve some units only
lint_off -rule UNUSEDPARAM -file "*sae_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*sae_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*sae_secded_pkg.sv"
// Resets also hold READY low and disable assertions while in reset, as the interface requires
lint_off -rule SYNCASYNCNET
