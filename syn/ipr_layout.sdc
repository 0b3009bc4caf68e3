source $::env(TOP_SDC_FILE)

# The top balances the clock trees of the units, so the register across a
# port sees the clock when the unit's own registers do. Every port delay
# therefore counts from the clock's arrival at one register of the unit
# rather than from the ideal edge, at each corner. Counted from the ideal
# edge, a unit's own tree would take its insertion delay from every output's
# budget and give it to every input, and hold repair would delay every input
# path by the whole tree. Synthesis keeps the ideal edge.
set far_register [lindex [all_registers -clock_pins] 0]
unset_input_delay -clock clk $in_ports
unset_output_delay -clock clk $out_ports
foreach direction {input output} all_ports [list $in_ports $out_ports] {
  set rows [expr {[dict exists $port_delays $direction] ? [dict get $port_delays $direction] : {}}]
  foreach port $all_ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    if {[dict exists $rows $name]} {
      lassign [dict get $rows $name] maximum minimum
    } elseif {[dict exists $rows *]} {
      lassign [dict get $rows *] maximum minimum
    } else {
      continue
    }
    set_${direction}_delay -clock clk -max $maximum -reference_pin $far_register $port
    set_${direction}_delay -clock clk -min $minimum -add_delay -reference_pin $far_register $port
  }
}

# The clock is propagated after the clock tree, so the skew that the 50 ps
# of synthesis covered is computed in layout. Hold keeps 20 ps for the gap
# between the route estimate and extraction, and for on-chip variation.
set_clock_uncertainty -hold 20 [get_clocks clk]
