source [file dirname [info script]]/report.tcl

# partition netlists linked into one design, slow corner only
define_corners WC
foreach library $::env(WC_LIB_FILES) {
  read_liberty -corner WC $library
}
foreach netlist $::env(PMAP_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set reset_fanout [cut_reset_nets 1]
set report_dir $::env(PMAP_REPORT_DIR)
file mkdir $report_dir

# cell counts, in all and per unit instance
set units $::env(PMAP_UNITS)
foreach unit $units {
  set unit_cells($unit) 0
  set unit_endpoints($unit) {}
}
set cell_total 0
foreach cell [sta::network_leaf_instances] {
  incr cell_total
  if { [regexp {^([^/.]+)[/.]} [get_full_name $cell] -> unit] && [info exists unit_cells($unit)] } {
    incr unit_cells($unit)
  }
}
array set macro_count {}
foreach cell [get_cells -hierarchical -filter "is_memory == 1" *] {
  incr macro_count([get_property $cell ref_name])
}
set flop_total 0
foreach cell [all_registers -cells] {
  if { ![get_property $cell is_memory] } {
    incr flop_total
  }
}

# Every unit instance gets a path group of its own before the first timing update,
# so that the design reports give the worst path of each unit in the same search.
set clock_name [get_name [lindex [all_clocks] 0]]
set other_pins {}
foreach pin [sta::endpoints] {
  if { [regexp {^([^/.]+)[/.]} [get_full_name $pin] -> unit] && [info exists unit_endpoints($unit)] } {
    lappend unit_endpoints($unit) $pin
  } else {
    lappend other_pins $pin
  }
}
foreach unit $units {
  set group_pins($unit) {}
  set ungrouped_pins($unit) {}
  foreach pin $unit_endpoints($unit) {
    if { [get_property $pin direction] == "input" && ![get_property $pin is_clock] } {
      lappend group_pins($unit) $pin
    } else {
      lappend ungrouped_pins($unit) $pin
    }
  }
  if { [llength $group_pins($unit)] > 0 } {
    group_path -name $unit -to $group_pins($unit)
  }
}

write_cells $report_dir $cell_total $flop_total $reset_fanout [array get macro_count]
write_setup_paths $report_dir

# worst setup path into each unit instance
set other_endpoints [llength $other_pins]
set other_failing 0
foreach pin $other_pins {
  if { [sta::endpoint_slack $pin $clock_name max] < 0 } {
    incr other_failing
  }
}
set handle [open $report_dir/units.txt w]
foreach unit $units {
  set failing 0
  foreach pin $group_pins($unit) {
    if { [sta::endpoint_slack $pin $unit max] < 0 } {
      incr failing
    }
  }
  foreach pin $ungrouped_pins($unit) {
    if { [sta::endpoint_slack $pin $clock_name max] < 0 } {
      incr failing
    }
  }
  puts $handle "unit $unit [llength $unit_endpoints($unit)] $unit_cells($unit) $failing"
  if { [llength $unit_endpoints($unit)] > 0 } {
    report_checks -path_delay max -scenes WC -group_path_count 1 -to $unit_endpoints($unit) \
      -fields {slew capacitance fanout} -digits 3 > $report_dir/unit_$unit.txt
  }
}
puts $handle "other $other_endpoints $other_failing"
close $handle

# Failing endpoints grouped by the unit they end in and the register or port their
# worst path starts at, bit indices dropped, with the worst path of every group.
proc bus_name { name } {
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}
set failing_ends [find_timing_paths -path_delay max -scenes WC -group_path_count 10000000 \
  -endpoint_path_count 1 -slack_max 0]
array set group_count {}
array set group_worst {}
foreach path_end $failing_ends {
  set slack [get_property $path_end slack]
  if { $slack >= 0 } {
    continue
  }
  set end_name [get_full_name [get_property $path_end endpoint]]
  if { ![regexp {^([^/.]+)[/.]} $end_name -> unit] || ![info exists unit_cells($unit)] } {
    set unit other
  }
  set start_pin [get_property $path_end startpoint]
  set start_name [get_full_name $start_pin]
  if { ![sta::Pin_is_top_level_port $start_pin] } {
    set start_name [get_full_name [get_cells -of_objects $start_pin]]
  }
  set key "$unit [bus_name $start_name]"
  if { ![info exists group_count($key)] } {
    set group_count($key) 0
  }
  incr group_count($key)
  if { ![info exists group_worst($key)] || $slack < [get_property $group_worst($key) slack] } {
    set group_worst($key) $path_end
  }
}
set handle [open $report_dir/failing_groups.txt w]
foreach key [lsort [array names group_count]] {
  puts $handle "group $key $group_count($key)"
}
close $handle
set worst_paths {}
foreach key [lsort [array names group_count]] {
  lappend worst_paths $group_worst($key)
}
set report_options [list -fields {slew capacitance fanout} -digits 3]
sta::parse_report_path_options "failing_groups" report_options "full" 0
sta::redirect_file_begin $report_dir/failing_paths.txt
sta::report_path_ends $worst_paths
sta::redirect_file_end
