rtl/pmap_pkg.sv
rtl/pmap_lookup_pkg.sv
rtl/pmap_ram_1r1w.sv
rtl/pmap_lookup_hash.sv
rtl/pmap_lookup_front.sv
rtl/pmap_lookup_context.sv
rtl/pmap_lookup_table.sv
rtl/pmap_lookup_stash.sv
rtl/pmap_lookup_decide.sv
rtl/pmap_lookup_sweep.sv
rtl/pmap_lookup.sv
rtl/pmap_ram_1r1w_checker.sv
rtl/pmap_lookup_checker.sv
