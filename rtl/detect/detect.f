detect/hm_detect_metric.sv
detect/hm_detect_plateau.sv
detect/hm_detect.sv
