# Global route layers and capacity
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.05

# A unit dense in flops wires most of its short nets on Metal2, which also
# carries the cell pin escapes. The global router then counts Metal2 tracks
# that the detailed router cannot use, so such a unit gets a larger cut.
if {[info exists ::env(KF_METAL2_ADJUSTMENT)]} {
  set_global_routing_layer_adjustment Metal2 $::env(KF_METAL2_ADJUSTMENT)
}

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
