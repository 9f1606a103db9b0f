rtl/pmap_pkg.sv
rtl/pmap_ctrl_pkg.sv
rtl/pmap_realigner_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_lookup_pkg.sv
rtl/pmap_decompress_pkg.sv
rtl/pmap_ram_1r1w.sv
rtl/pmap_reset_sync.sv
rtl/pmap_pipe_delay.sv
rtl/pmap_tcam_match.sv
rtl/pmap_tcam_pick.sv
rtl/pmap_ctrl_axil.sv
rtl/pmap_ctrl_table.sv
rtl/pmap_ctrl_tables.sv
rtl/pmap_ctrl_counters.sv
rtl/pmap_ctrl.sv
rtl/pmap_timebase.sv
rtl/pmap_ingress.sv
rtl/pmap_parser_layer.sv
rtl/pmap_parser.sv
rtl/pmap_classifier.sv
rtl/pmap_crc_constgen.sv
rtl/pmap_crc_lane.sv
rtl/pmap_crc_columns.sv
rtl/pmap_crc.sv
rtl/pmap_deparser_rebuild.sv
rtl/pmap_deparser.sv
rtl/pmap_realigner_shift.sv
rtl/pmap_realigner_port.sv
rtl/pmap_realigner.sv
rtl/pmap_egress.sv
rtl/pmap_decompress_image.sv
rtl/pmap_top.sv
