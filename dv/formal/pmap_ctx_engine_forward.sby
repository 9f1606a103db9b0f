[tasks]
bmc
cover

[options]
# clocked assertions are checked one step late, so depth 14 judges S25 up to step 12, five
# operations behind the first one after reset, the last of them reading the memory
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 13
vcd off
# the cover passes in about 120 s alone; the bmc task does not finish within 1,500 s in the
# narrow configuration, so a longer limit would only hold a job
bmc: timeout 300
cover: timeout 900

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D PMAP_PROOF -D PMAP_PROOF_NARROW --blackboxed-module pmap_ctx_engine_comp --blackboxed-module pmap_ctx_engine_comp_prep pmap_pkg.sv pmap_crc_pkg.sv pmap_format_pkg.sv pmap_lookup_pkg.sv pmap_decompress_pkg.sv pmap_compress_pkg.sv pmap_ctx_pkg.sv pmap_ram_1r1w.sv pmap_decompress_prepare.sv pmap_decompress_decode.sv pmap_ctx_engine_track.sv pmap_ctx_engine_fit.sv pmap_ctx_engine_comp_row.sv pmap_ctx_engine_comp_pick.sv pmap_ctx_engine_comp_prep.sv pmap_ctx_engine_comp.sv pmap_ctx_engine_decomp.sv pmap_ctx_engine_store.sv pmap_ctx_engine.sv pmap_ctx_engine_formal_checker.sv pmap_ctx_engine_forward_formal.sv --top pmap_ctx_engine_forward_formal
cutpoint -blackbox
prep -top pmap_ctx_engine_forward_formal
opt_dff
opt -fast
wreduce
opt_clean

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
dv/formal/pmap_ctx_engine_forward_formal.sv
