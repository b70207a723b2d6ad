lassign $argv lanes out_dir threads top sdc
if {$lanes eq ""} { set lanes 16 }
# A unit can be synthesized alone, with its input and output budgets taken
# from the SDC given (the block's by default), to iterate on its timing faster than the whole build.
if {$top eq ""} { set top rgl_link }
if {$sdc eq ""} { set sdc syn/rgl_link.sdc }
if {$out_dir eq ""} { set out_dir build/synth }
if {$threads eq ""} { set threads 1 }
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir
set_thread_count $threads

# LIBRARIES
# RVT cells at the slow corner, the macros last because the first file sets the units
foreach group {SIMPLE AO OA INVBUF SEQ} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
read_liberty $lib_dir/fakeram7_256x256.lib $lib_dir/fakeram7_64x256.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# UNITS
# Every unit that rgl_link instantiates stays a module of its own, with the
# ports of its text, so that equivalence is proved module by module (equiv.sh).
proc read_text {name} {
  set text_file [open $name]
  set text [read $text_file]
  close $text_file
  return $text
}
set top_text [read_text rtl/$top.v]
set unit_modules {}
if {$top eq "rgl_link"} {
  foreach {match unit} [regexp -all -inline -line {^\s*(rgl_\w+)\s*#\(} $top_text] {
    lappend unit_modules $unit
  }
}

# The receive unpacker holds most of the cells and was still undecided after
# 15 minutes as one equivalence job, so its parts stay modules too, and so do
# the stages of the parse and each lookup level of their pointer doubling,
# so that no job holds two levels of lookups. The RAM wrapper is flattened.
# The parse differs by build, so each part is named by a pattern that fits
# only that name (last letter as ?), which warns instead of failing in the
# build that does not hold it. A part that stands in several places may be
# written in variants (name$1 ..), which equiv.sh proves together.
set parted {rgl_rx_unpacker rgl_rx_parse rgl_rx_parse_decode rgl_rx_parse_double
  rgl_rx_beat_parse rgl_rx_beat_decode}
if {$top ni [concat rgl_link rgl_rx_unpacker]} {
  set parted [lrange $parted 1 end]
}
foreach unit $parted {
  foreach {match part} [regexp -all -inline -line {^\s*(rgl_\w+)\s+(?:#\(|u_\w+\s*\()} [read_text rtl/$unit.v]] {
    if {$part ne "rgl_ram_1rw"} {
      lappend unit_modules [string replace $part end end ?]
    }
  }
}
set unit_modules [lsort -unique $unit_modules]
if {[llength $unit_modules] > 0} {
  set_keep_hierarchy -in_place $unit_modules
}

# RTL
set list_file [open rtl/rgl_link.f]
set words [regsub -all {//[^\n]*} [read $list_file] ""]
close $list_file
set sources {}
foreach word $words {
  if {[regexp {^\+incdir\+([^+]+)} $word -> dir]} {
    read_rtl -include $dir
  } elseif {![string match *fakeram* $word]} {
    lappend sources $word
  }
}
set parameters {}
if {[regexp {parameter\s+LANES\s*=} $top_text]} {
  set parameters [list -parameter LANES=$lanes]
}
read_rtl -top $top -define RGL_USE_MACROS {*}$parameters {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity

read_sdc $sdc

# Buffer trees of high-fan-out nets go into the netlist instead of being left
# to layout. Otherwise report_checks and worst_slack time those nets unbuffered
# and read up to 400 ps worse than the layout estimate (FLOW-040).
set_layout_estimate -figures {pin_trees 4 hand_over 0}
# Four builds from seeds 0 to 3, of which the one that rates best by the
# estimate stands (FLOW-047). A change of any unit's text draws every unit's
# cells anew, and one build moved units with unchanged RTL by up to 340 ps.
synthesize -tries 4 -stages $out_dir/stages
write_netlist $out_dir/$top.v

# REPORTS
report_design_area > $out_dir/area.rpt
report_cell_usage -flat >> $out_dir/area.rpt
report_checks -path_count 10 -format end > $out_dir/timing.rpt
report_checks >> $out_dir/timing.rpt

# worst paths ending in each unit, by instance name of the top level
set units [regexp -all -inline {(?:\)|rgl_\w+)\s+(u_\w+)\s*\(} $top_text]
foreach {match unit} $units {
  set ends [get_cells -quiet $unit/*]
  puts "unit $unit: [llength $ends] cells"
  if {[llength $ends] > 0} {
    report_checks -to $ends -path_count 3 -format end > $out_dir/timing_$unit.rpt
    report_checks -to $ends >> $out_dir/timing_$unit.rpt
  }
}
report_checks -to [all_outputs] > $out_dir/timing_outputs.rpt

set slack [worst_slack -max]
puts [format "worst setup slack %.1f ps" $slack]
if {$slack < 0} {
  puts [format "setup slack is negative at %.1f MHz" [expr {1e6 / [get_property [get_clocks clk] period]}]]
  exit 1
}
