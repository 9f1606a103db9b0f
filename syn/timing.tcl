source $::env(SCRIPTS_DIR)/load.tcl

set placed [expr { [info exists ::env(PMAP_PLACED)] && $::env(PMAP_PLACED) }]
if { $placed } {
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
} else {
  load_design 1_synth.odb 1_synth.sdc
}

# Only data pins are timed. Before placement the reset net is not buffered, so
# the data paths through it are cut at its driving cell as well, which is far
# faster than a false path through the net on the full top.
set sta_recovery_removal_checks_enabled 0
set reset_fanout 0
set reset_nets [dict create]
foreach pin [all_registers -async_pins] {
  set net [get_nets -quiet -of_objects $pin]
  if { [llength $net] > 0 } {
    dict set reset_nets [get_full_name $net] $net
  }
}
foreach net [dict values $reset_nets] {
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  if { [llength $drivers] > 0 } {
    set cell [get_cells -of_objects [lindex $drivers 0]]
    if { [string match TIE* [get_property $cell ref_name]] } {
      continue
    }
    if { !$placed } {
      set_disable_timing $cell
    }
  }
  set fanout [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
  set reset_fanout [expr { max($reset_fanout, $fanout) }]
}

set report_dir $::env(PMAP_REPORT_DIR)
file mkdir $report_dir

# cell counts
set block [ord::get_db_block]
set cell_total 0
set flop_total 0
array set macro_count {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cell_total
  if { [$master isBlock] } {
    incr macro_count([$master getName])
  } elseif { [$master isSequential] } {
    incr flop_total
  }
}

# every macro must come with its abstract and both corner libraries
set library_errors {}
foreach macro [array names macro_count] {
  foreach variable {ADDITIONAL_LEFS ADDITIONAL_LIBS WC_LIB_FILES BC_LIB_FILES} {
    if { [lsearch -glob $::env($variable) "*/$macro.*"] < 0 } {
      lappend library_errors "$macro is missing from $variable"
    }
  }
}

set handle [open $report_dir/cells.txt w]
puts $handle "design $::env(DESIGN_NAME)"
puts $handle "cells $cell_total"
puts $handle "sequential $flop_total"
puts $handle "reset_fanout $reset_fanout"
foreach macro [lsort [array names macro_count]] {
  puts $handle "macro $macro $macro_count($macro)"
}
foreach error $library_errors {
  puts $handle "library_error $error"
}
close $handle

# worst setup path at the slow corner
set clock [lindex [all_clocks] 0]
set handle [open $report_dir/clock.txt w]
puts $handle "period [get_property $clock period]"
close $handle

report_checks -path_delay max -scenes WC -group_path_count 1 \
  -fields {slew capacitance fanout} -digits 3 > $report_dir/setup_path.txt
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end > $report_dir/setup_endpoints.txt
report_checks -path_delay max -scenes WC -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -fields {slew capacitance fanout} -digits 3 > $report_dir/register_path.txt
