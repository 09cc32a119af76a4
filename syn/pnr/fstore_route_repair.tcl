# Frame store repair on the routed wires

# Repair setup and then hold once more on the extracted wires, and route the
# changed nets again. The repairs before routing leave cells of size 1 and 2
# on nets from the write buffer, the capture reader and the count inputs that
# come out of detailed routing with 0.2 to 0.6 pF, far above the global
# route's estimate. In the layout of 19163f4 each such cell took 1.2 to
# 2.4 ns, and the unit missed setup by 0.584 ns. On the same commit,
# with the clock pin of fstore_pins.tcl, the routed wires missed setup by
# 0.489 ns on 27 endpoints before this repair. Aimed at zero slack, the repair
# reached +0.010 ns, and the finished layout, whose metal fill adds
# capacitance, missed by 0.090 ns on 5 endpoints. Aimed 0.25 ns past zero, it
# reached +0.269 ns here and +0.239 ns in the finished layout.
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
