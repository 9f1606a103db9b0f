[tasks]
pdr
kind
cover

[options]
pdr: mode prove
kind: mode prove
kind: depth 2
cover: mode cover
cover: depth 12
timeout 120

[engines]
pdr: abc pdr
kind: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D PMAP_PROOF pmap_pkg.sv pmap_egress.sv pmap_egress_formal.sv --top pmap_egress_formal
prep -top pmap_egress_formal

[files]
rtl/pmap_pkg.sv
rtl/pmap_egress.sv
dv/formal/pmap_egress_formal.sv
