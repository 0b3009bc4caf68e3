# 491.52 MHz, ASAP7 units are picoseconds
set clk_period 2035
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays of the design in DESIGN_NAME from syn/port_budgets.tsv, where a
# later row replaces an earlier one. The delays of a net between two units
# add up to the period, so the assembled block meets the clock wherever each
# unit meets its own.
set in_ports [all_inputs -no_clocks]
set out_ports [all_outputs]
set port_delays [dict create]
set channel [open [file join [file dirname [info script]] port_budgets.tsv]]
while {[gets $channel line] >= 0} {
  set words [regexp -all -inline {\S+} [lindex [split $line #] 0]]
  if {[llength $words] != 5 || ![string match [lindex $words 0] $::env(DESIGN_NAME)]} {
    continue
  }
  lassign $words unit port direction maximum minimum
  if {$direction eq "input"} {
    set ports [expr {$port eq "*" ? $in_ports : [get_ports $port]}]
    set_input_delay -clock clk -max $maximum $ports
    set_input_delay -clock clk -min $minimum $ports
  } else {
    set ports [expr {$port eq "*" ? $out_ports : [get_ports $port]}]
    set_output_delay -clock clk -max $maximum $ports
    set_output_delay -clock clk -min $minimum $ports
  }
  dict set port_delays $direction $port [list $maximum $minimum]
}
close $channel

# A port is driven as by the port buffer of the neighbour's layout, and loaded
# by that buffer's input (0.51 fF) and 50 um of top wire at 0.173 fF/um.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load 10 $out_ports
