# Platform settings, then timing without clock reconvergence pessimism removal.
# OpenROAD's timing engine stops in its CRPR search under the borrowing of our
# clock-gate latches (sta::CheckCrpr::findCrpr), so we leave the removal out.
# The analysis is then more pessimistic, never less.
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
set ::sta_crpr_enabled 0
