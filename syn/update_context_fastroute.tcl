# Routing layers and capacity for the update_context partition

# Keep 10% of each layer in reserve rather than the platform's 25%. With a
# pin on every edge track, the first gcells inside the left edge need nearly
# all of their horizontal tracks for the pin nets alone.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.10
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
