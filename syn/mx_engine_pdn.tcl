source $::env(PLATFORM_DIR)/pdn.tcl

# LANE GRID
# The core grid's TopMetal2 stripes run on over every lane and drop onto its
# TopMetal1 stripes, which are the power pins of the lane's abstract. The
# lane's obstructions keep the core grid's TopMetal1 stripes off it.
define_pdn_grid -name {lane} -macro -cells {ovf_lane} -voltage_domains {CORE} -halo {2.0}
add_pdn_connect -grid {lane} -layers {TopMetal1 TopMetal2}
