# Maintenance pipeline of the weight store (sae_weight_maintenance)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_maintenance
export DESIGN_NICKNAME = weight_maintenance

# The unit has about 6,000 ports (the read words of both banks), far more than
# the die of its cells has room for at the default pin spacing, so the die is
# made larger and the pins are placed one track apart.
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
