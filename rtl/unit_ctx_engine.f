rtl/pmap_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_format_pkg.sv
rtl/pmap_lookup_pkg.sv
rtl/pmap_decompress_pkg.sv
rtl/pmap_compress_pkg.sv
rtl/pmap_ctx_pkg.sv
rtl/pmap_ram_1r1w.sv
rtl/pmap_decompress_prepare.sv
rtl/pmap_decompress_decode.sv
rtl/pmap_ctx_engine_track.sv
rtl/pmap_ctx_engine_fit.sv
rtl/pmap_ctx_engine_comp_row.sv
rtl/pmap_ctx_engine_comp_pick.sv
rtl/pmap_ctx_engine_comp_prep.sv
rtl/pmap_ctx_engine_comp.sv
rtl/pmap_ctx_engine_decomp.sv
rtl/pmap_ctx_engine_store.sv
rtl/pmap_ctx_engine.sv
rtl/pmap_ctx_engine_checker.sv
