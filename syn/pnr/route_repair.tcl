# Repair on the routed wires, for the units that config.mk names

# Repair setup and then hold once more on the extracted wires, aiming 0.25 ns
# past zero setup slack, and route the changed nets again. The repairs before
# routing work on the global route's estimate of the wires, which the routed
# wires and the metal fill can exceed (config.mk gives the figures by unit).
puts "pnr: repairing setup and hold on the routed wires"
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
set routed_spef $::env(RESULTS_DIR)/5_2_route_repair.spef
write_spef $routed_spef
read_spef $routed_spef
puts "pnr: routed setup slack [worst_slack -max -scene slow] ns and hold slack\
  [worst_slack -min -scene fast] ns before the repair"

# Keep the global routes of the nets that the repair leaves alone
global_route -start_incremental
repair_timing -setup -setup_margin 0.25 -verbose
repair_timing -hold -hold_margin 0.05 -verbose
detailed_placement
global_route -end_incremental

# Route the changed nets with the step's own options
detailed_route {*}$::all_args
