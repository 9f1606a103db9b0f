source $::env(SCRIPTS_DIR)/load.tcl

load_design 1_synth.odb 1_synth.sdc

source [file dirname [info script]]/report.tcl
set reset_fanout [cut_reset_nets 1]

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

write_cells $report_dir $cell_total $flop_total $reset_fanout [array get macro_count]
write_setup_paths $report_dir
