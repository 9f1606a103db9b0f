rtl/pmap_pkg.sv
rtl/pmap_tcam_match.sv
rtl/pmap_tcam_pick.sv
rtl/pmap_classifier.sv
rtl/pmap_tcam_checker.sv
rtl/pmap_classifier_checker.sv
