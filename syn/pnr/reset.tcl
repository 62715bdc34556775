# Reset timing before the clock tree

# Read the constraints again with the reset timed
# Placement has buffered rst_n by this step, so its paths now mean something. The flow
# clears SDC_FILE before this step, so the file is found beside this script.
set ::spt_reset_buffered 1
read_sdc [file join [file dirname [file normalize [info script]]] .. spt_top.sdc]
puts "reset.tcl: rst_n timed from here on"
