rtl/pmap_pkg.sv
rtl/pmap_ctrl_pkg.sv
rtl/pmap_ctrl_axil.sv
rtl/pmap_ctrl_table.sv
rtl/pmap_ctrl_tables.sv
rtl/pmap_ctrl_counters.sv
rtl/pmap_ctrl.sv
rtl/pmap_ctrl_checker.sv
