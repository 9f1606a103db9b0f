[tasks]
prove
cover

[options]
# a case is checked four steps after reset at the earliest and its assertion is judged one
# step later; nothing but the two stages of the engine's preparation holds state, so induction
# of depth 6 is complete
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 7
# the prove task does not finish within 3,600 s either, so a longer limit would only hold a job
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang pmap_pkg.sv pmap_crc_pkg.sv pmap_format_pkg.sv pmap_lookup_pkg.sv pmap_decompress_pkg.sv pmap_compress_pkg.sv pmap_ctx_pkg.sv pmap_ctx_engine_track.sv pmap_ctx_engine_fit.sv pmap_ctx_engine_comp_prep.sv pmap_decompress_prepare.sv pmap_decompress_decode.sv pmap_lsb_roundtrip_checker.sv pmap_lsb_roundtrip_formal.sv --top pmap_lsb_roundtrip_formal
prep -top pmap_lsb_roundtrip_formal

[files]
rtl/pmap_pkg.sv
rtl/pmap_crc_pkg.sv
rtl/pmap_format_pkg.sv
rtl/pmap_lookup_pkg.sv
rtl/pmap_decompress_pkg.sv
rtl/pmap_compress_pkg.sv
rtl/pmap_ctx_pkg.sv
rtl/pmap_ctx_engine_track.sv
rtl/pmap_ctx_engine_fit.sv
rtl/pmap_ctx_engine_comp_prep.sv
rtl/pmap_decompress_prepare.sv
rtl/pmap_decompress_decode.sv
rtl/pmap_lsb_roundtrip_checker.sv
dv/formal/pmap_lsb_roundtrip_formal.sv
