# The checker's properties by field together give the round trip and the width rule in
# full. sn_rule and sn_trip take every k_sn at once. Each ts task takes one k_ts, and ts_other
# takes 0 and every width no format can carry, so the ts tasks cover all 64 values. The
# implied task covers a timestamp left out, offsets covers DTS and DID against the decoded
# fields, and join covers the fit of the two fields together.
[tasks]
sn_rule field
sn_trip field
implied field
offsets field
join
ts_k1 field ts
ts_k2 field ts
ts_k3 field ts
ts_k4 field ts
ts_k5 field ts
ts_k6 field ts
ts_k7 field ts
ts_k8 field ts
ts_k9 field ts
ts_k10 field ts
ts_k11 field ts
ts_k12 field ts
ts_k13 field ts
ts_k14 field ts
ts_k15 field ts
ts_k16 field ts
ts_k32 field ts
ts_other field ts
cover

[options]
# Only the join task reads the preparation's registers, and a case is judged there four steps
# after reset at the earliest, so its induction needs six steps. Every other property holds
# in any state of the checker, so one step is complete.
~cover: mode prove
field: depth 1
join: depth 6
cover: mode cover
cover: depth 7
timeout 300

# bitwuzla takes minutes over the DTS sums of a narrow timestamp, which yices proves in seconds
[engines]
~offsets: smtbmc bitwuzla
offsets: smtbmc yices

[script]
~ts: read_slang -f pmap_lsb_roundtrip.f
ts_k1: read_slang -D TS_WIDTH=1 -f pmap_lsb_roundtrip.f
ts_k2: read_slang -D TS_WIDTH=2 -f pmap_lsb_roundtrip.f
ts_k3: read_slang -D TS_WIDTH=3 -f pmap_lsb_roundtrip.f
ts_k4: read_slang -D TS_WIDTH=4 -f pmap_lsb_roundtrip.f
ts_k5: read_slang -D TS_WIDTH=5 -f pmap_lsb_roundtrip.f
ts_k6: read_slang -D TS_WIDTH=6 -f pmap_lsb_roundtrip.f
ts_k7: read_slang -D TS_WIDTH=7 -f pmap_lsb_roundtrip.f
ts_k8: read_slang -D TS_WIDTH=8 -f pmap_lsb_roundtrip.f
ts_k9: read_slang -D TS_WIDTH=9 -f pmap_lsb_roundtrip.f
ts_k10: read_slang -D TS_WIDTH=10 -f pmap_lsb_roundtrip.f
ts_k11: read_slang -D TS_WIDTH=11 -f pmap_lsb_roundtrip.f
ts_k12: read_slang -D TS_WIDTH=12 -f pmap_lsb_roundtrip.f
ts_k13: read_slang -D TS_WIDTH=13 -f pmap_lsb_roundtrip.f
ts_k14: read_slang -D TS_WIDTH=14 -f pmap_lsb_roundtrip.f
ts_k15: read_slang -D TS_WIDTH=15 -f pmap_lsb_roundtrip.f
ts_k16: read_slang -D TS_WIDTH=16 -f pmap_lsb_roundtrip.f
ts_k32: read_slang -D TS_WIDTH=32 -f pmap_lsb_roundtrip.f
ts_other: read_slang -D TS_OTHER_WIDTHS -f pmap_lsb_roundtrip.f
prep -top pmap_lsb_roundtrip_formal
sn_rule: chformal -assert -remove pmap_lsb_roundtrip_formal/u_checker.lsb_* pmap_lsb_roundtrip_formal/u_checker.lsb_sn_width_rule %d
sn_trip: chformal -assert -remove pmap_lsb_roundtrip_formal/u_checker.lsb_* pmap_lsb_roundtrip_formal/u_checker.lsb_sn_roundtrip %d
implied: chformal -assert -remove pmap_lsb_roundtrip_formal/u_checker.lsb_* pmap_lsb_roundtrip_formal/u_checker.lsb_implied_* %d
offsets: chformal -assert -remove pmap_lsb_roundtrip_formal/u_checker.lsb_* pmap_lsb_roundtrip_formal/u_checker.lsb_did_follows pmap_lsb_roundtrip_formal/u_checker.lsb_dts_follows %u %d
join: chformal -assert -remove pmap_lsb_roundtrip_formal/u_checker.lsb_* pmap_lsb_roundtrip_formal/u_checker.lsb_fit_joined %d
ts: chformal -assert -remove pmap_lsb_roundtrip_formal/u_checker.lsb_* pmap_lsb_roundtrip_formal/u_checker.lsb_ts_width_rule pmap_lsb_roundtrip_formal/u_checker.lsb_ts_roundtrip %u %d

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
dv/formal/pmap_lsb_roundtrip.f
