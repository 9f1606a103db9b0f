# Before placement the reset net is not buffered, so only data pins are timed and
# the data paths through the net are cut at its driving cell, which is far faster
# than a false path through the net on the full top. Returns the largest reset fan-out.
proc cut_reset_nets { cut } {
  if { $cut } {
    set ::sta_recovery_removal_checks_enabled 0
  }
  set reset_fanout 0
  set reset_nets [dict create]
  foreach pin [all_registers -async_pins] {
    set net [get_nets -quiet -of_objects $pin]
    if { [llength $net] > 0 } {
      dict set reset_nets [get_full_name $net] $net
    }
  }
  foreach net [dict values $reset_nets] {
    set drivers [sta::net_driver_pins $net]
    if { [llength $drivers] > 0 && ![sta::Pin_is_top_level_port [lindex $drivers 0]] } {
      set cell [get_cells -of_objects [lindex $drivers 0]]
      if { [string match TIE* [get_property $cell ref_name]] } {
        continue
      }
      if { $cut } {
        set_disable_timing $cell
      }
    }
    set fanout [llength [sta::net_load_pins $net]]
    set reset_fanout [expr { max($reset_fanout, $fanout) }]
  }
  return $reset_fanout
}

# Every macro must come with its abstract and both corner libraries.
proc write_cells { report_dir cell_total flop_total reset_fanout macro_counts } {
  set handle [open $report_dir/cells.txt w]
  puts $handle "design $::env(DESIGN_NAME)"
  puts $handle "cells $cell_total"
  puts $handle "sequential $flop_total"
  puts $handle "reset_fanout $reset_fanout"
  foreach {macro count} [lsort -stride 2 $macro_counts] {
    puts $handle "macro $macro $count"
    foreach variable {ADDITIONAL_LEFS ADDITIONAL_LIBS WC_LIB_FILES BC_LIB_FILES} {
      if { [lsearch -glob $::env($variable) "*/$macro.*"] < 0 } {
        puts $handle "library_error $macro is missing from $variable"
      }
    }
  }
  close $handle
}

# worst setup path at the slow corner
proc write_setup_paths { report_dir } {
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
}
