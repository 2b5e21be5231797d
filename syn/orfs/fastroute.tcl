# Global routing layers. The stock 5 % adjustment leaves Metal2 and Metal3 looking nearly
# empty, so flop-heavy units got almost every wire there and failed detailed routing on
# Metal2 shorts at pin access; reserving more of the lower layers sends longer wires up.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4-Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
