rtl/pmap_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_crc_constgen.sv
rtl/pmap_crc_lane.sv
rtl/pmap_crc_base_lane.sv
rtl/pmap_crc_columns.sv
rtl/pmap_crc.sv
rtl/pmap_crc_constgen_checker.sv
rtl/pmap_crc_lane_checker.sv
rtl/pmap_crc_checker.sv
