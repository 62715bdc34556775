# Synthesis script for gatesyn

proc fail {message} {
  puts stderr "ERROR: synth.tcl: $message"
  exit 1
}

# Collect the words
set single {top out sdc threads paths}
set repeated {lib macro_lib file include define param dont_use reset stages}
foreach key $repeated {
  set opt($key) {}
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    fail "word '$word' is not KEY=VALUE"
  }
  if {$key in $single} {
    set opt($key) $value
  } elseif {$key in $repeated} {
    lappend opt($key) $value
  } else {
    fail "unknown key '$key'"
  }
}
foreach key $single {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    fail "missing $key=VALUE"
  }
}
foreach key {lib file} {
  if {[llength $opt($key)] == 0} {
    fail "no $key= given"
  }
}
set top $opt(top)
set out $opt(out)
file mkdir $out

# Read the cell libraries, then the macros
# The first library read sets the time unit, so the macros' ns libraries go last.
foreach lib [concat $opt(lib) $opt(macro_lib)] {
  puts "synth.tcl: reading library $lib"
  read_liberty $lib
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}

# Set the build rules
set_thread_count $opt(threads)
set_design_rules -same_polarity
if {[llength $opt(reset)] > 0} {
  set_reset_inputs $opt(reset)
}

# Read the design
set rtl_args [list -top $top]
foreach dir $opt(include) {
  lappend rtl_args -include $dir
}
foreach define $opt(define) {
  lappend rtl_args -define $define
}
foreach param $opt(param) {
  lappend rtl_args -parameter $param
}
puts "synth.tcl: reading [llength $opt(file)] source files, top $top, parameters: [expr {[llength $opt(param)] ? [join $opt(param)] : {defaults}}]"
read_rtl {*}$rtl_args {*}$opt(file)

# Read the constraints
read_sdc $opt(sdc)
set clocks [get_clocks *]
if {[llength $clocks] == 0} {
  fail "$opt(sdc) creates no clock, so nothing would be timed"
}
foreach clock $clocks {
  puts "synth.tcl: clock [get_full_name $clock] period [get_property $clock period]"
}

# Build the netlist
# The stages guide the equivalence check and leave the netlist as it is.
puts "synth.tcl: synthesizing"
if {[llength $opt(stages)] > 0} {
  file delete -force [lindex $opt(stages) end]
  synthesize -stages [lindex $opt(stages) end]
} else {
  synthesize
}

# Write the netlist
write_netlist $out/$top.v
puts "synth.tcl: wrote $out/$top.v"

proc append_line {path text} {
  set channel [open $path a]
  puts $channel $text
  close $channel
}

# Report timing
set timing $out/timing.rpt
set channel [open $timing w]
puts $channel "## results"
close $channel
report_results >> $timing
append_line $timing "## wns"
report_wns >> $timing
append_line $timing "## tns"
report_tns >> $timing
append_line $timing "## worst paths"
report_checks -path_count $opt(paths) >> $timing
report_checks -path_count 100000000 -format end > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Report cells, macros and flop memories
set cells $out/cells.rpt
set channel [open $cells w]
puts $channel "## cell usage"
close $channel
report_cell_usage >> $cells
append_line $cells "## design area"
report_design_area >> $cells
set channel [open $cells a]
puts $channel "## macros"
foreach macro [get_cells -filter {is_macro == true}] {
  puts $channel "[get_full_name $macro] [get_property $macro ref_name]"
}
puts $channel "## flop memories"
close $channel
report_memories >> $cells

# Find the worst endpoint of each unit
proc unit_of {endpoint} {
  set slash [string first / $endpoint]
  if {$slash < 0} {
    return "(outputs)"
  }
  set dot [string first . $endpoint]
  if {$dot < 0 || $dot > $slash} {
    return "(top)"
  }
  regsub -all {\[[0-9]+\]} [string range $endpoint 0 [expr {$dot - 1}]] {[*]} unit
  return $unit
}

set channel [open $out/endpoints.rpt r]
while {[gets $channel line] >= 0} {
  if {![string match "Endpoint *" $line]} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+(?:[eE][-+]?[0-9]+)?)(,|$)} $line -> endpoint slack]} {
    fail "endpoints.rpt: cannot read '$line'"
  }
  set unit [unit_of $endpoint]
  set slack [expr {double($slack)}]
  if {![info exists worst($unit)] || $slack < [lindex $worst($unit) 1]} {
    set worst($unit) [list $endpoint $slack]
  }
}
close $channel

# Report the worst path of each unit
set units $out/units.rpt
close [open $units w]
foreach unit [lsort [array names worst]] {
  set endpoint [lindex $worst($unit) 0]
  append_line $units "## unit $unit"
  if {$unit eq "(outputs)"} {
    report_checks -to [get_ports $endpoint] -path_count 1 >> $units
  } else {
    report_checks -to [get_pins $endpoint] -path_count 1 >> $units
  }
}
puts "synth.tcl: wrote reports in $out"
