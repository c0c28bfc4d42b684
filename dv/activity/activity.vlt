`verilator_config
// Toggle coverage measures the RTL only
coverage_off -file "*dv/*"
