# Power of the sae_top netlist from the activity of one measured window

foreach name {SAE_LIBS SAE_NETLIST SAE_VCD SAE_SCOPE SAE_CLOCK_PS} {
  if {![info exists ::env($name)]} {
    puts "power.tcl: $name is not set"
    exit 1
  }
}

foreach lib $::env(SAE_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SAE_NETLIST)
link_design sae_top

# Ideal clock, no clock tree before placement
create_clock -name clk -period $::env(SAE_CLOCK_PS) [get_ports clk]

read_vcd -scope $::env(SAE_SCOPE) $::env(SAE_VCD)
report_activity_annotation

puts "== total"
report_power -digits 6

puts "== units"
report_power -instances [get_cells *] -digits 6
puts "== end"
