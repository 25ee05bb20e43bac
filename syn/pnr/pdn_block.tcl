# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
# Rails on M1 and M2, stripes on M5 and a ring on M4 and M5. The block's
# pins are the M5 shapes, so the level above straps them from M6.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} -core_offset {0.084}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} -offset {1.5} \
  -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M4 M5}

# MACRO GRID
# The RAM macros have their supply rails on M4, under the M5 stripes. The grid
# has no halo, because a halo clears the M4 ring beside every macro that sits
# within about 1 um of the core edge. Rows keep 3 um from the macros, so the
# rails do not need one.
define_pdn_grid -name {macros} -voltage_domains {CORE} -macro -default \
  -orient {R0 R180 MX MY}
add_pdn_connect -grid {macros} -layers {M4 M5}
