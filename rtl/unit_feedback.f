rtl/pmap_pkg.sv
rtl/pmap_feedback.sv
rtl/pmap_feedback_checker.sv
