rtl/pmap_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_format_pkg.sv
rtl/pmap_lookup_pkg.sv
rtl/pmap_decompress_pkg.sv
rtl/pmap_pipe_delay.sv
rtl/pmap_decompress_prepare.sv
rtl/pmap_decompress_decode.sv
rtl/pmap_decompress_unpack.sv
rtl/pmap_decompress_rebuild.sv
rtl/pmap_decompress_decode_checker.sv
rtl/pmap_decompress_unpack_checker.sv
rtl/pmap_decompress_rebuild_checker.sv
