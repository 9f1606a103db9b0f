rtl/pmap_ram_1r1w.sv
rtl/pmap_reset_sync.sv
