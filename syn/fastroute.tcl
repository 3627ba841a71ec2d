# Global routing layers

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)

# Derate Metal2 and Metal3 more than the upper layers. With an even 5 % the
# global router put 95 % of the wire on Metal2 and Metal3, and the detailed
# router then met the pin access vias of every cell on the same tracks.
set_global_routing_layer_adjustment Metal2 0.35
set_global_routing_layer_adjustment Metal3 0.20
set_global_routing_layer_adjustment Metal4 0.05
set_global_routing_layer_adjustment Metal5 0.05
