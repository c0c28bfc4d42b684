# Laid-out modules, from the DESIGN_NAME of each syn/pnr/*.mk
set unit_modules {}
foreach config [lsort [glob -nocomplain [file join [file dirname [info script]] pnr *.mk]]] {
  set handle [open $config]
  if {[regexp -line {^export DESIGN_NAME\s*=\s*(\S+)} [read $handle] -> module]} {
    lappend unit_modules $module
  }
  close $handle
}
