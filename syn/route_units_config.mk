# Route lookup unit layout configuration for ASAP7

include $(dir $(lastword $(MAKEFILE_LIST)))route_config.mk
include $(CAY_ROOT)/syn/units.mk
