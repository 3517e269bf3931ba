# Global routing capacity

# Keep a quarter of every routing layer free for the detailed router. The
# platform keeps 5 percent, and the scheduler's first layout, with global
# routing free of overflow, ended its detailed routing passes with thousands of
# Metal2 shorts and spacing faults among the cells' pin accesses.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.25

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
