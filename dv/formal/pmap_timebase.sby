[tasks]
proof_pdr proof pdr
layout_pdr layout pdr
proof_kind proof kind
layout_kind layout kind
proof_cover proof cover

[options]
pdr: mode prove
kind: mode prove
kind: depth 3
cover: mode cover
cover: depth 16
# layout_pdr took 75 s on a loaded machine, too close to a limit of 120 s
timeout 600

[engines]
pdr: abc pdr
kind: smtbmc boolector
cover: smtbmc yices

[script]
proof: read_slang -D PMAP_PROOF pmap_pkg.sv pmap_ram_1r1w.sv pmap_timebase.sv pmap_timebase_formal.sv --top pmap_timebase_formal
layout: read_slang -D PMAP_LAYOUT pmap_pkg.sv pmap_ram_1r1w.sv pmap_timebase.sv pmap_timebase_formal.sv --top pmap_timebase_formal
prep -top pmap_timebase_formal

[files]
rtl/pmap_pkg.sv
rtl/pmap_ram_1r1w.sv
rtl/pmap_timebase.sv
dv/formal/pmap_timebase_formal.sv
