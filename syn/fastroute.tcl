# ROUTING LAYERS
# The kit's script leaves 95 % of every layer to the global router, which
# then keeps a datapath piece's wires on Metal2 and Metal3 and leaves Metal4
# and Metal5 nearly empty. Detailed routing of mtf_kf_view_state and
# mtf_rz_filter then had 18,927 and 33,346 violations after one pass, nearly
# all Metal2 shorts and spacing faults, so the lower layers get less
# capacity here.
set_global_routing_layer_adjustment Metal2 0.6
set_global_routing_layer_adjustment Metal3 0.4
set_global_routing_layer_adjustment Metal4-$::env(MAX_ROUTING_LAYER) 0.2

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
