`verilator_config

// the synchronized reset is the asynchronous reset of every other flop, and the
// control port gates its readies with it so the first cycle after reset accepts
lint_off -rule SYNCASYNCNET -file "*rtl/pmap_reset_sync.sv"

// package constants are shared with the testbenches and the software header
lint_off -rule UNUSEDPARAM -file "*rtl/pmap_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pmap_crc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pmap_lookup_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pmap_decompress_pkg.sv"

// observation signals read by the bound checkers only
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_realigner.sv" -match "*shift_egress_*_d5*"

// fields of the plan register that only the first beat decision uses upstream
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_realigner_port.sv" -match "*plan_q*"

// tables, time base and crc lanes for the context path, whose lookup, context
// engine and action units are not yet connected in the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*ctrl_profile_table*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*ctrl_format_table*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*class_lookup_maint_s15*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*class_lookup_key_s15*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*timebase_stash_visit_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*timebase_lookup_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*crc_*_result_s*"
