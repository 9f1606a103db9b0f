[tasks]
stages1_kind stages1 kind
stages4_kind stages4 kind
stages19_kind stages19 kind
stages48_kind stages48 kind
stages19_pdr stages19 pdr
stages48_cover stages48 cover

[options]
kind: mode prove
kind: depth 2
pdr: mode prove
cover: mode cover
cover: depth 56
timeout 120

[engines]
kind: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc yices

[script]
stages1: read_slang -G STAGES=1 -G WIDTH=7 pmap_pipe_delay.sv pmap_pipe_delay_formal.sv --top pmap_pipe_delay_formal
stages4: read_slang -G STAGES=4 -G WIDTH=7 pmap_pipe_delay.sv pmap_pipe_delay_formal.sv --top pmap_pipe_delay_formal
stages19: read_slang -G STAGES=19 -G WIDTH=7 pmap_pipe_delay.sv pmap_pipe_delay_formal.sv --top pmap_pipe_delay_formal
stages48: read_slang -G STAGES=48 -G WIDTH=7 pmap_pipe_delay.sv pmap_pipe_delay_formal.sv --top pmap_pipe_delay_formal
prep -top pmap_pipe_delay_formal

[files]
rtl/pmap_pipe_delay.sv
dv/formal/pmap_pipe_delay_formal.sv
