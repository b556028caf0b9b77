# GLOBAL ROUTING LAYERS
# Global routing keeps half of each layer's tracks, the flow's own default, for the
# detailed router. The platform keeps 5%, which left Metal2 and Metal3 at about 40%
# of their tracks on average and Metal4 and Metal5 under 8%, and Metal2 shorted where
# the cell pins are dense.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.5
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
