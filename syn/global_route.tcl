# Global routing margin

# The platform holds back 25% of every routing layer from global routing. At
# the layout size the hold buffers and the macro pins leave the global router
# far over capacity with that margin, so we hold back 10% and leave the rest to
# the detailed router.
set_global_routing_layer_adjustment \
  $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.10
