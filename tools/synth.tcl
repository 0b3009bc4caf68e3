lassign $argv top out_dir
if {$top eq "" || $out_dir eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP OUT_DIR"
  exit 2
}
file mkdir $out_dir

proc env_words {name} {
  if {[info exists ::env($name)]} {
    return [string trim $::env($name)]
  }
  return {}
}

# libraries, standard cells first so that picoseconds stay the unit
foreach lib [env_words SYNTH_LIBS] {
  read_liberty $lib
}
foreach lib [env_words SYNTH_MACRO_LIBS] {
  read_liberty $lib
}
set_dont_use [env_words SYNTH_DONT_USE]
set_thread_count [expr {[env_words SYNTH_THREADS] eq "" ? 1 : [env_words SYNTH_THREADS]}]

# sources from the project file list
set files {}
set rtl_options [list -top $top]
set list_file [env_words SYNTH_FILELIST]
set channel [open $list_file r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
    foreach d [split [string trimright $dir +] +] {
      lappend rtl_options -include $d
    }
  } else {
    lappend files $line
  }
}
close $channel
foreach define [env_words SYNTH_DEFINES] {
  lappend rtl_options -define $define
}
foreach module [env_words SYNTH_BLACKBOX] {
  lappend rtl_options -blackbox $module
}
read_rtl {*}$rtl_options $files

set_design_rules -same_polarity
read_sdc [env_words SYNTH_SDC]

set synth_options [list -effort [expr {[env_words SYNTH_EFFORT] eq "" ? "medium" : [env_words SYNTH_EFFORT]}]]
if {[env_words SYNTH_STAGES] ne ""} {
  lappend synth_options -stages [env_words SYNTH_STAGES]
}
synthesize {*}$synth_options

# reports
report_results > $out_dir/$top.results.rpt
report_checks -path_count 20 > $out_dir/$top.timing.rpt
report_checks -path_count 200 -format end > $out_dir/$top.endpoints.rpt
report_estimate -path_count 4 > $out_dir/$top.estimate.rpt
report_cell_usage > $out_dir/$top.cells.rpt
report_memories > $out_dir/$top.memories.rpt
write_netlist $out_dir/$top.v

# one summary line for the unit table
set cells [get_cells *]
set area 0.0
set macros 0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
# report_checks leaves out the buffers that layout adds on wide nets, so its
# slack is kept beside the estimate of FLOW-040 but does not decide the unit
set slack [worst_slack -max]
set summary [format "cells %7d  area %10.1f um2  macros %3d  unbuffered %8.1f ps" \
  [llength $cells] $area $macros $slack]
puts "SYNTH-SUMMARY $summary"
