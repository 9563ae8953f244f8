# CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# CORE GRID
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# UNIT GRID
# A dot unit's power pins are its M5 straps and the M5 sides of its ring,
# and it routes no higher than M5. The core grid keeps out of each unit and
# of the halo that also cuts the rows, so that the unit's edge pins stay
# reachable, except for the M6 straps, which cross the unit. This grid puts
# a via wherever one of them meets an M5 pin.
set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
define_pdn_grid -name {unit} -voltage_domains {CORE} -macro -cells {ywm_dot_unit} \
  -halo [list $halo_x $halo_y $halo_x $halo_y]
add_pdn_connect -grid {unit} -layers {M5 M6}
