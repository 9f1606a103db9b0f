[tasks]
bmc
cover

[options]
# clocked assertions are checked one step late, so depth 13 judges S25 up to step 11, four
# same-context operations behind the first one after reset
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13
vcd off
# both tasks pass in about 200 s alone, and the model build alone took over 250 s on a loaded machine
timeout 900

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D PMAP_PROOF --blackboxed-module pmap_ctx_engine_decomp pmap_pkg.sv pmap_crc_pkg.sv pmap_format_pkg.sv pmap_lookup_pkg.sv pmap_decompress_pkg.sv pmap_compress_pkg.sv pmap_ctx_pkg.sv pmap_ram_1r1w.sv pmap_decompress_prepare.sv pmap_decompress_decode.sv pmap_ctx_engine_track.sv pmap_ctx_engine_fit.sv pmap_ctx_engine_comp_row.sv pmap_ctx_engine_comp_pick.sv pmap_ctx_engine_comp_prep.sv pmap_ctx_engine_comp.sv pmap_ctx_engine_decomp.sv pmap_ctx_engine_store.sv pmap_ctx_engine.sv pmap_ctx_engine_formal_checker.sv pmap_ctx_engine_none_formal.sv --top pmap_ctx_engine_none_formal
cutpoint -blackbox
prep -top pmap_ctx_engine_none_formal

[files]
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
rtl/pmap_ctx_engine_formal_checker.sv
dv/formal/pmap_ctx_engine_none_formal.sv
