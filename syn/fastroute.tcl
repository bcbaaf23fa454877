# Global routing layers and capacity
# Detailed routing of the DFE and slicer left nearly all its violations on Metal2, where every cell pin
# is reached from Metal1, while the global route used under 2 % of Metal4 and Metal5. We hold back half
# of Metal2 and a third of Metal3 for pin access, so the global route takes longer wires higher up.
set_global_routing_layer_adjustment Metal2 0.5
set_global_routing_layer_adjustment Metal3 0.3
set_global_routing_layer_adjustment Metal4-Metal5 0.05

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
