`verilator_config
// Testbench code is not measured, and leaving it out shortens the builds
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
