# Global routing layers

# Route on Metal2 to Metal5 at full track capacity.
# The platform's 5 % derating left the FFT one track short in three cells along the SRAM pin edges,
# at 13 % routing use overall, and global routing stops on any overflow.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.0
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
