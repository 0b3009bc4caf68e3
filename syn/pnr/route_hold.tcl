# Slew, capacitance and hold are repaired once more on the extracted wires of
# the detailed route. The global-route estimate was up to 28 ps off the
# extracted delay at macro pins, and nets that it put under their slew limit
# were over it after extraction. The new cells are placed and routed
# incrementally.
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_2_route_hold.spef
read_spef $::env(RESULTS_DIR)/5_2_route_hold.spef

# repair and legalize
global_route -start_incremental
repair_design_helper
repair_timing -hold -hold_margin $::env(ROUTE_HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose

# hold buffers placed in front of far macro pins can drive their wires past
# the slew limit, so the design rules are repaired once more after them
repair_design_helper
detailed_placement
check_placement -verbose
global_route -end_incremental

# route the new and moved nets with the step's own arguments
detailed_route {*}$::all_args
