# Setup timing of a placed piece on placement parasitics, per corner, after global placement and
# the placement's repair_design
source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_4_place_resized.odb 2_floorplan.sdc
estimate_parasitics -placement
set reports $::env(SF_PLACED_DIR)

# Cells along a path and the share of its delay that is wire
proc path_summary {path_end} {
  set points [get_property $path_end points]
  set cells 0
  set wire 0.0
  set previous ""
  foreach point $points {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {$previous != ""} {
      set step [expr {$arrival - [lindex $previous 1]}]
      set from [lindex $previous 0]
      if {[get_property $pin is_port] || [get_property $from is_port]
          || [get_full_name [get_cells -of_objects $from]]
          != [get_full_name [get_cells -of_objects $pin]]} {
        set wire [expr {$wire + $step}]
      } else {
        incr cells
      }
    }
    set previous [list $pin $arrival]
  }
  return [format "%s -> %s slack %.1f arrival %.1f cells %d wire %.1f" \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] \
    [get_property $path_end slack] [lindex $previous 1] $cells $wire]
}

set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set groups [dict create \
  in_out [list -from $inputs -to [all_outputs]] \
  in_reg [list -from $inputs -to [all_registers -data_pins]] \
  reg_reg [list -from [all_registers -clock_pins] -to [all_registers -data_pins]] \
  reg_out [list -from [all_registers -clock_pins] -to [all_outputs]]]

set summary [open $reports/summary.txt w]
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0 -format end -digits 1 > $reports/${corner}_failing.rpt
  report_checks -scenes $corner -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 > $reports/${corner}_worst.rpt
  set failing [find_timing_paths -scenes $corner -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path_end $failing {
    set tns [expr {$tns + [get_property $path_end slack]}]
  }
  # One path per group (clk and the asynchronous resets), so take the least slack of them
  set worst ""
  foreach path_end [find_timing_paths -scenes $corner -path_delay max] {
    set slack [get_property $path_end slack]
    if {$worst == "" || $slack < $worst} {
      set worst $slack
    }
  }
  puts $summary [format "%s worst %.1f tns %.1f failing %d" $corner $worst $tns [llength $failing]]
  dict for {name options} $groups {
    set ends [find_timing_paths -scenes $corner -path_delay max {*}$options \
      -group_path_count 3 -endpoint_path_count 1]
    foreach path_end $ends {
      puts $summary "$corner $name [path_summary $path_end]"
    }
    if {[llength $ends] > 0} {
      report_checks -scenes $corner -path_delay max {*}$options -fields {fanout cap} \
        -digits 1 > $reports/${corner}_${name}.rpt
    }
  }
}

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && ![string match {TAPCELL*} [$master getName]]} {
    incr cells
  }
}
set die [[ord::get_db_block] getDieArea]
puts $summary "cells $cells"
puts $summary [format "die %.1f x %.1f um" [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
close $summary
