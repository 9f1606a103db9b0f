[tasks]
bmc_ip ip bmc
bmc_rtp rtp bmc
cover rtp

[options]
# clocked assertions are checked one step late, so depth 10 judges S25 up to step 8, two
# operations issued back to back after reset; depth 11 did not finish within 40 minutes
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
vcd off
# bmc_ip and cover: three times the longest passing task under a full CI load. bmc_rtp passed
# with bitwuzla in 1,342 s run alone on a loaded machine and has twice that; with yices it did not
# finish step 9 within 1,800 s
bmc_ip: timeout 600
bmc_rtp: timeout 2700
cover: timeout 600

[engines]
bmc_ip: smtbmc yices
bmc_rtp: smtbmc bitwuzla
cover: smtbmc yices

[script]
ip: read_slang -D PMAP_PROOF -G RTP_FLOWS=0 --blackboxed-module pmap_ctx_engine_decomp pmap_pkg.sv pmap_crc_pkg.sv pmap_format_pkg.sv pmap_lookup_pkg.sv pmap_decompress_pkg.sv pmap_compress_pkg.sv pmap_ctx_pkg.sv pmap_ram_1r1w.sv pmap_decompress_prepare.sv pmap_decompress_decode.sv pmap_ctx_engine_track.sv pmap_ctx_engine_fit.sv pmap_ctx_engine_comp_row.sv pmap_ctx_engine_comp_pick.sv pmap_ctx_engine_comp_prep.sv pmap_ctx_engine_comp.sv pmap_ctx_engine_decomp.sv pmap_ctx_engine_store.sv pmap_ctx_engine.sv pmap_ctx_engine_comp_formal_checker.sv pmap_ctx_engine_comp_forward_formal.sv --top pmap_ctx_engine_comp_forward_formal
rtp: read_slang -D PMAP_PROOF --blackboxed-module pmap_ctx_engine_decomp pmap_pkg.sv pmap_crc_pkg.sv pmap_format_pkg.sv pmap_lookup_pkg.sv pmap_decompress_pkg.sv pmap_compress_pkg.sv pmap_ctx_pkg.sv pmap_ram_1r1w.sv pmap_decompress_prepare.sv pmap_decompress_decode.sv pmap_ctx_engine_track.sv pmap_ctx_engine_fit.sv pmap_ctx_engine_comp_row.sv pmap_ctx_engine_comp_pick.sv pmap_ctx_engine_comp_prep.sv pmap_ctx_engine_comp.sv pmap_ctx_engine_decomp.sv pmap_ctx_engine_store.sv pmap_ctx_engine.sv pmap_ctx_engine_comp_formal_checker.sv pmap_ctx_engine_comp_forward_formal.sv --top pmap_ctx_engine_comp_forward_formal
cutpoint -blackbox
prep -top pmap_ctx_engine_comp_forward_formal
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
rtl/pmap_ctx_engine_comp_formal_checker.sv
dv/formal/pmap_ctx_engine_comp_forward_formal.sv
