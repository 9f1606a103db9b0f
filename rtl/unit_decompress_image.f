rtl/pmap_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_format_pkg.sv
rtl/pmap_lookup_pkg.sv
rtl/pmap_decompress_pkg.sv
rtl/pmap_pipe_delay.sv
rtl/pmap_crc_constgen.sv
rtl/pmap_crc_lane.sv
rtl/pmap_crc_base_lane.sv
rtl/pmap_crc_columns.sv
rtl/pmap_crc.sv
rtl/pmap_decompress_image.sv
rtl/pmap_crc_constgen_checker.sv
rtl/pmap_crc_lane_checker.sv
rtl/pmap_crc_checker.sv
rtl/pmap_decompress_image_checker.sv
