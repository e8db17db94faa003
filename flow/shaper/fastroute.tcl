# Global-route layer capacities and routing layers of opah_shaper (read by the flow's floorplan
# and global-route steps through FASTROUTE_TCL; flow/shaper/config.mk says why).
set_global_routing_layer_adjustment met1 0.4
set_global_routing_layer_adjustment met2 0.3
set_global_routing_layer_adjustment met3-$::env(MAX_ROUTING_LAYER) 0.2

set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
