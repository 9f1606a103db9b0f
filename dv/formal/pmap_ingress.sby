[tasks]
pdr
kind
cover

[options]
pdr: mode prove
kind: mode prove
kind: depth 2
cover: mode cover
cover: depth 40
# pdr passes in about 30 s alone and took over 120 s on a loaded machine, because abc retries an
# output past its own time limit in a later pass
timeout 600

[engines]
pdr: abc pdr
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D PMAP_PROOF pmap_pkg.sv pmap_ingress.sv pmap_ingress_formal.sv --top pmap_ingress_formal
prep -top pmap_ingress_formal

[files]
rtl/pmap_pkg.sv
rtl/pmap_ingress.sv
dv/formal/pmap_ingress_formal.sv
