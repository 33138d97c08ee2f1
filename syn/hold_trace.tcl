# Hold paths of a placed piece after clock tree synthesis and before any hold repair, with the
# whole clock path of launch and capture, at each corner. It builds the flow's own clock tree
# again on the placed database (3_place.odb) with the arguments of the flow's CTS step, put
# together as the flow's cts.tcl does (keep the two alike), and times it on placement
# parasitics, as the flow's hold repair does. SF_TRACE_DIR names the directory for the reports.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_place.odb 3_place.sdc
set reports $::env(SF_TRACE_DIR)
file mkdir $reports

repair_clock_inverters
set cts_args [list -sink_clustering_enable -repair_clock_nets]
append_env_var cts_args CTS_BUF_DISTANCE -distance_between_buffers 1
append_env_var cts_args CTS_CLUSTER_SIZE -sink_clustering_size 1
append_env_var cts_args CTS_CLUSTER_DIAMETER -sink_clustering_max_diameter 1
append_env_var cts_args CTS_BUF_LIST -buf_list 1
append_env_var cts_args CTS_LIB_NAME -library 1
if {[env_var_exists_and_non_empty CTS_ARGS]} {
  set cts_args $::env(CTS_ARGS)
}
set_dont_use $::env(DONT_USE_CELLS)
clock_tree_synthesis {*}$cts_args
set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
detailed_placement
estimate_parasitics -placement

# Clock pins of the macros and of the flops, apart
set macro_clocks {}
set flop_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set inst [[sta::sta_to_db_pin $pin] getInst]
  if {[[$inst getMaster] isBlock]} {
    lappend macro_clocks $pin
  } else {
    lappend flop_clocks $pin
  }
}

set summary [open $reports/summary.txt w]
puts $summary "macro clock pins [llength $macro_clocks]"
puts $summary "flop clock pins [llength $flop_clocks]"
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay min -group_path_count 3 -endpoint_path_count 1 \
    -format full_clock_expanded -fields {slew capacitance fanout} -digits 1 \
    > $reports/${corner}_hold.rpt
  report_checks -scenes $corner -path_delay min -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0 -format end -digits 1 > $reports/${corner}_failing.rpt
  report_clock_latency -scenes $corner -digits 1 > $reports/${corner}_latency.rpt
}
# Rise arrival of the clock at each kind of sink, over the corners
foreach kind {macro flop} {
  set pins [set ${kind}_clocks]
  if {[llength $pins] == 0} {
    continue
  }
  set early 1e30
  set late -1e30
  foreach pin $pins {
    set early [expr {min($early, [get_property $pin arrival_min_rise])}]
    set late [expr {max($late, [get_property $pin arrival_max_rise])}]
  }
  puts $summary [format "%s clock arrival %.1f to %.1f ps" $kind $early $late]
}
close $summary
