# Global routing layers

# Derate Metal2 and Metal3, which carry the pin access of the cells. With the platform's
# derating of 5% on every layer the global router left most wires on Metal2, and the detailed
# router of the larger units did not converge on the Metal2 shorts and spacing faults.
set_global_routing_layer_adjustment Metal2 0.5
set_global_routing_layer_adjustment Metal3 0.3
set_global_routing_layer_adjustment Metal4-Metal5 0.1

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
