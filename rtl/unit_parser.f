rtl/pmap_pkg.sv
rtl/pmap_tcam_match.sv
rtl/pmap_tcam_pick.sv
rtl/pmap_parser_layer.sv
rtl/pmap_parser.sv
rtl/pmap_tcam_checker.sv
rtl/pmap_parser_checker.sv
