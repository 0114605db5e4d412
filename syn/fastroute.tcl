# Global routing capacity per layer. The platform keeps 95% of every layer, so global
# routing filled Metal2 and Metal3 along the port edges and left Metal4 and Metal5 nearly
# empty. Metal2 also takes the standard cells' pin access, so it keeps half its tracks.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.40
set_global_routing_layer_adjustment Metal4-Metal5 0.20

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
