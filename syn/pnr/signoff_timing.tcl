read_db $::env(PNR_RESULTS)/6_final.odb
foreach lib $::env(PNR_LIBS) {
  read_liberty $lib
}

# The flow writes the driving cell with the name of the library it timed
# with, which is the WC one. The name is dropped so that the same cell of
# this corner's library drives the inputs.
set channel [open $::env(PNR_RESULTS)/6_final.sdc]
set constraints [read $channel]
close $channel
regsub -all -line {^(set_driving_cell.*) -library \S+} $constraints {\1} constraints
set corner_sdc $::env(PNR_RESULTS)/6_final_$::env(CORNER).sdc
set channel [open $corner_sdc w]
puts -nonewline $channel $constraints
close $channel
read_sdc $corner_sdc
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(PNR_RESULTS)/6_final.spef

# worst paths for the log
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout}
report_checks -path_delay min -group_path_count 3 -fields {slew cap fanout}
check_setup -unconstrained_endpoints -loops

# limits of the Liberty files, and of the design where it sets any
report_check_types -max_slew -max_capacitance -max_fanout -violators

# clock arrival at the registers, for the port latency of the constraints
report_clock_latency

# summary lines that the run script reads
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_worst_slack -min -digits 1
report_tns -min -digits 1
puts "limit violations slew [sta::max_slew_violation_count] capacitance [sta::max_capacitance_violation_count] fanout [sta::max_fanout_violation_count]"
