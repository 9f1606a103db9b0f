rtl/pmap_pkg.sv
rtl/pmap_ram_1r1w.sv
rtl/pmap_deparser_rebuild.sv
rtl/pmap_deparser.sv
rtl/pmap_deparser_checker.sv
