rtl/pmap_ram_1r1w_checker.sv
rtl/pmap_ctrl_checker.sv
rtl/pmap_timebase_checker.sv
rtl/pmap_ingress_checker.sv
rtl/pmap_tcam_checker.sv
rtl/pmap_parser_checker.sv
rtl/pmap_classifier_checker.sv
rtl/pmap_lookup_checker.sv
rtl/pmap_decompress_decode_checker.sv
rtl/pmap_decompress_unpack_checker.sv
rtl/pmap_decompress_image_checker.sv
rtl/pmap_decompress_rebuild_checker.sv
rtl/pmap_compress_prepare_checker.sv
rtl/pmap_compress_pack_checker.sv
rtl/pmap_compress_checker.sv
rtl/pmap_ctx_engine_checker.sv
rtl/pmap_crc_constgen_checker.sv
rtl/pmap_crc_lane_checker.sv
rtl/pmap_crc_checker.sv
rtl/pmap_deparser_checker.sv
rtl/pmap_realigner_checker.sv
rtl/pmap_realigner_port_checker.sv
rtl/pmap_egress_checker.sv
rtl/pmap_feedback_checker.sv
rtl/pmap_top_checker.sv
rtl/pmap_pipe_delay_formal_checker.sv
rtl/pmap_ingress_formal_checker.sv
rtl/pmap_timebase_formal_checker.sv
rtl/pmap_egress_formal_checker.sv
