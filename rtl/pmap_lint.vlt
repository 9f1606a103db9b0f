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

// observation signals read by the bound checkers only
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_lookup.sv" -match "*table_ram_wr_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_lookup.sv" -match "*table_overlay_word_s18*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_lookup.sv" -match "*decide_live_*_s19*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_lookup.sv" -match "*decide_first_agrees_s19*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_lookup.sv" -match "*decide_ahead_timed_out_s19*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_lookup.sv" -match "*front_item_s16*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_ctx_engine.sv" -match "*forward_s24*"

// a maintenance word ends at the lookup, and the engine reads the lookup result instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*lookup_ctx_maint_s20*"

// the lookup forms its key from the header vector, and the classifier's own key output is
// compared by the classifier testbench only
lint_off -rule UNUSEDSIGNAL -file "*rtl/pmap_top.sv" -match "*class_lookup_key_s15*"
