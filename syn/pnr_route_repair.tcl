# Sourced after detailed routing. The flow's last timing repair works on
# global-route parasitics, and hold misses of up to 45 ps at the slow corner
# appeared only once the routed wires were extracted, on paths between two
# clock gates whose leaves differ by over 100 ps. The routed wires are
# extracted here, setup and then hold are repaired on them, hold with a
# margin, and the nets that the repairs changed are placed and routed again.
# The setup repair closed a KP4 path into a data bank's address pins that the
# global-route parasitics had left 234 ps short and the routed wires 15 ps.
set ::sta_recovery_removal_checks_enabled 1
set_propagated_clock [all_clocks]

set route_repair_hold_margin 15
set route_repair_spef $::env(RESULTS_DIR)/5_2_route_extracted.spef

# the flow sources this file inside a procedure, and its detailed routing
# arguments are a global of the stage's script
if {![info exists ::all_args]} {
  error "route repair: the arguments of detailed routing are not set, so the changed nets cannot be routed again"
}

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $route_repair_spef
read_spef $route_repair_spef

global_route -start_incremental
repair_timing -setup -verbose
repair_timing -hold -hold_margin $route_repair_hold_margin -verbose
detailed_placement
global_route -end_incremental
detailed_route {*}$::all_args
