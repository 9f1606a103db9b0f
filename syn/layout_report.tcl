source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(PMAP_STAGE)
if { $stage == "routed" } {
  # the final constraints are written only with the GDS, which route-unit stops short of
  if { [file exists $::env(RESULTS_DIR)/6_final.sdc] } {
    load_design 6_final.odb 6_final.sdc
  } else {
    load_design 6_final.odb 6_1_fill.sdc
  }
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif { $stage == "placed" } {
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
} else {
  error "unknown stage $stage"
}

source [file dirname [info script]]/report.tcl
set reset_fanout [cut_reset_nets 0]

set report_dir $::env(PMAP_REPORT_DIR)
file mkdir $report_dir

# cells, area and utilization
set block [ord::get_db_block]
set cell_total 0
set flop_total 0
set cell_area 0
set macro_area 0
array set macro_count {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { [$master getWidth] * [$master getHeight] }]
  if { [$master isBlock] } {
    incr macro_count([$master getName])
    set macro_area [expr { $macro_area + $area }]
    incr cell_total
  } elseif { [$master getType] != "CORE_SPACER" } {
    set cell_area [expr { $cell_area + $area }]
    incr cell_total
    if { [$master isSequential] } {
      incr flop_total
    }
  }
}
write_cells $report_dir $cell_total $flop_total $reset_fanout [array get macro_count]

set micron [$block getDbUnitsPerMicron]
set square [expr { double($micron) * $micron }]
set die [$block getDieArea]
set core [$block getCoreArea]
set handle [open $report_dir/area.txt w]
puts $handle "stage $stage"
puts $handle "pins [llength [$block getBTerms]]"
puts $handle "die_um [expr { [$die dx] / double($micron) }] [expr { [$die dy] / double($micron) }]"
puts $handle "core_area_um2 [expr { [$core dx] * double([$core dy]) / $square }]"
puts $handle "cell_area_um2 [expr { $cell_area / $square }]"
puts $handle "macro_area_um2 [expr { $macro_area / $square }]"
close $handle

# worst paths per corner
# The release of the reset is timed by the recovery and removal checks, which OpenSTA
# puts in a path group of their own and counts with the setup and hold endpoints.
set ::sta_recovery_removal_checks_enabled 1
set data_groups [lsearch -all -inline -not -exact [sta::path_group_names] asynchronous]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 1 -path_group $data_groups \
    -fields {slew capacitance fanout} -digits 3 > $report_dir/setup_$corner.txt
  report_checks -path_delay min -scenes $corner -group_path_count 1 -path_group $data_groups \
    -fields {slew capacitance fanout} -digits 3 > $report_dir/hold_$corner.txt
  report_checks -path_delay max -scenes $corner -group_path_count 1 -path_group asynchronous \
    -fields {slew capacitance fanout} -digits 3 > $report_dir/recovery_$corner.txt
  report_checks -path_delay min -scenes $corner -group_path_count 1 -path_group asynchronous \
    -fields {slew capacitance fanout} -digits 3 > $report_dir/removal_$corner.txt
  report_power -scene $corner -digits 6 > $report_dir/power_$corner.txt
}
report_checks -path_delay max -scenes WC -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -fields {slew capacitance fanout} -digits 3 > $report_dir/register_path.txt

# failing endpoints by check and corner
set clock [lindex [all_clocks] 0]
set handle [open $report_dir/clock.txt w]
puts $handle "period [get_property $clock period]"
foreach min_max {max min} {
  set violations [sta::endpoint_violation_count $min_max]
  puts $handle "${min_max}_failing_endpoints $violations"
  set failing($min_max) [expr { max($violations, 1) }]
}
close $handle
set handle [open $report_dir/failing_endpoints.txt w]
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner -slack_max 0 \
      -group_path_count $failing($min_max) -endpoint_path_count 1 -unique_paths_to_endpoint] {
      set role [$path_end check_role]
      if { $role == "recovery" || $role == "removal" } {
        set check $role
      } elseif { $min_max == "max" } {
        set check setup
      } else {
        set check hold
      }
      puts $handle "$check $corner [get_full_name [$path_end pin]] [sta::format_time [$path_end slack] 6]"
    }
  }
}
close $handle

# The router's own antenna check runs before fill, so it is repeated on the final database.
if { $stage == "routed" } {
  set handle [open $report_dir/routing.txt w]
  puts $handle "routed [design_is_routed]"
  puts $handle "antenna_nets [check_antennas -report_file $report_dir/antenna.log]"
  close $handle
}
