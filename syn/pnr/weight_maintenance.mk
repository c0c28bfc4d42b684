# Maintenance pipeline of the weight store (sae_weight_maintenance)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_maintenance
export DESIGN_NICKNAME = weight_maintenance

# About 6,000 ports do not fit around the die of a 45 % floorplan with the
# pins two tracks apart. We lower the utilization and allow a pin on every
# track.
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
