rtl/pmap_pkg.sv
rtl/pmap_realigner_pkg.sv
rtl/pmap_ram_1r1w.sv
rtl/pmap_realigner_port.sv
rtl/pmap_realigner_shift.sv
rtl/pmap_realigner.sv
rtl/pmap_realigner_port_checker.sv
rtl/pmap_realigner_checker.sv
