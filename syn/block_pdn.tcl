# A hard block keeps its grid below TopMetal2. The parent's TopMetal2
# stripes cross the block and drop onto its TopMetal1 stripes, which the
# abstract gives as the block's power pins.
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

define_pdn_grid -name {block} -voltage_domains {CORE} -pins {TopMetal1}
add_pdn_stripe -grid {block} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins
add_pdn_stripe -grid {block} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600}
add_pdn_connect -grid {block} -layers {Metal1 TopMetal1}
