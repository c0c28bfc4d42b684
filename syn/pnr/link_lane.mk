# One lane of the link receiver (sae_link_lane)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_link_lane
export DESIGN_NICKNAME = link_lane

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Hold is repaired to 20 ps rather than 0 ps, because the first run on the
# current constraints ended 0.1 ps short at BC after routing
export HOLD_SLACK_MARGIN = 20
