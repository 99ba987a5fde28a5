# Loden-RL global route layers of the whole design

# Start from the platform layer settings
source $::env(PLATFORM_DIR)/fastroute.tcl

# Reserve half of M6 in global route. Over the RAM macros M6 is the only
# horizontal layer, and at the platform's quarter the detailed route found more
# nets than tracks there.
set_global_routing_layer_adjustment M6 0.5
