ingress/hm_ingress_agc.sv
ingress/hm_ingress_cond.sv
ingress/hm_ingress.sv
