pmap_pkg.sv
pmap_crc_pkg.sv
pmap_format_pkg.sv
pmap_lookup_pkg.sv
pmap_decompress_pkg.sv
pmap_compress_pkg.sv
pmap_ctx_pkg.sv
pmap_ctx_engine_track.sv
pmap_ctx_engine_fit.sv
pmap_ctx_engine_comp_prep.sv
pmap_decompress_prepare.sv
pmap_decompress_decode.sv
pmap_lsb_roundtrip_checker.sv
pmap_lsb_roundtrip_formal.sv
--top pmap_lsb_roundtrip_formal
