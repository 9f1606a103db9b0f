rtl/pmap_pkg.sv
rtl/pmap_egress.sv
rtl/pmap_egress_checker.sv
