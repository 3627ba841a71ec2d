detect/hm_detect_pkg.sv
detect/hm_detect_lag.sv
detect/hm_detect_window.sv
detect/hm_detect_metric.sv
detect/hm_detect_plateau.sv
detect/hm_detect.sv
