rtl/pmap_pkg.sv
rtl/pmap_ingress.sv
rtl/pmap_ingress_checker.sv
