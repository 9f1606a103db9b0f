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

write_cells $report_dir $cell_total $flop_total $reset_fanout [array get macro_count]
write_setup_paths $report_dir

# worst setup path into each unit instance
set clock_name [get_name [lindex [all_clocks] 0]]
set other_endpoints 0
set other_failing 0
foreach pin [sta::endpoints] {
  if { [regexp {^([^/.]+)[/.]} [get_full_name $pin] -> unit] && [info exists unit_endpoints($unit)] } {
    lappend unit_endpoints($unit) $pin
  } else {
    incr other_endpoints
    if { [sta::endpoint_slack $pin $clock_name max] < 0 } {
      incr other_failing
    }
  }
}
set handle [open $report_dir/units.txt w]
foreach unit $units {
  set failing 0
  foreach pin $unit_endpoints($unit) {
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
