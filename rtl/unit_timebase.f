rtl/pmap_pkg.sv
rtl/pmap_ram_1r1w.sv
rtl/pmap_ram_1r1w_checker.sv
rtl/pmap_timebase.sv
rtl/pmap_timebase_checker.sv
