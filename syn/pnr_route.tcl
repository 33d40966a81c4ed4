source [file join [file dirname [info script]] pnr_hold.tcl]

# The platform reserves 25% of every routing layer for the detailed router.
# The reduced build then overflows next to the link input pins, so global
# routing is given 10%, the value the router proposes for this design.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.10
