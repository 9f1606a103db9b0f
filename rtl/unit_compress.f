rtl/pmap_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_format_pkg.sv
rtl/pmap_compress_pkg.sv
rtl/pmap_pipe_delay.sv
rtl/pmap_compress_reciprocal.sv
rtl/pmap_compress_fit.sv
rtl/pmap_compress_prepare.sv
rtl/pmap_compress_pack.sv
rtl/pmap_compress.sv
rtl/pmap_compress_prepare_checker.sv
rtl/pmap_compress_pack_checker.sv
rtl/pmap_compress_checker.sv
