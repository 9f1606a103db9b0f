rtl/pmap_pkg.sv
rtl/pmap_ctrl_pkg.sv
rtl/pmap_realigner_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_format_pkg.sv
rtl/pmap_lookup_pkg.sv
rtl/pmap_decompress_pkg.sv
rtl/pmap_compress_pkg.sv
rtl/pmap_ctx_pkg.sv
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
rtl/pmap_lookup_hash.sv
rtl/pmap_lookup_front.sv
rtl/pmap_lookup_context.sv
rtl/pmap_lookup_table.sv
rtl/pmap_lookup_stash.sv
rtl/pmap_lookup_decide.sv
rtl/pmap_lookup_sweep.sv
rtl/pmap_lookup.sv
rtl/pmap_decompress_prepare.sv
rtl/pmap_decompress_decode.sv
rtl/pmap_decompress_unpack.sv
rtl/pmap_decompress_image.sv
rtl/pmap_decompress_rebuild.sv
rtl/pmap_compress_reciprocal.sv
rtl/pmap_compress_fit.sv
rtl/pmap_compress_prepare.sv
rtl/pmap_compress_pack.sv
rtl/pmap_compress.sv
rtl/pmap_ctx_engine_track.sv
rtl/pmap_ctx_engine_fit.sv
rtl/pmap_ctx_engine_comp_row.sv
rtl/pmap_ctx_engine_comp_pick.sv
rtl/pmap_ctx_engine_comp_prep.sv
rtl/pmap_ctx_engine_comp.sv
rtl/pmap_ctx_engine_decomp.sv
rtl/pmap_ctx_engine_store.sv
rtl/pmap_ctx_engine.sv
rtl/pmap_crc_constgen.sv
rtl/pmap_crc_lane.sv
rtl/pmap_crc_base_lane.sv
rtl/pmap_crc_columns.sv
rtl/pmap_crc.sv
rtl/pmap_deparser_rebuild.sv
rtl/pmap_deparser.sv
rtl/pmap_realigner_shift.sv
rtl/pmap_realigner_port.sv
rtl/pmap_realigner.sv
rtl/pmap_egress.sv
rtl/pmap_feedback.sv
rtl/pmap_top.sv
