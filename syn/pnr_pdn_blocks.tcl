# POWER GRID FOR BLOCKS
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# The platform's grid for blocks joins macro supply pins on M5 only. The RAM
# macros have theirs on M4, under the M5 stripes, so M4 is joined as well, or
# the RAMs stay unpowered and the final IR drop check fails.
add_pdn_connect -grid {ElementGrid} -layers {M4 M5}
