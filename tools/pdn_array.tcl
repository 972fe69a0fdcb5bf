# Power grid of the blend array runs around hardened rows (make pnr-raster,
# make pnr-raster64), whose cell PNR_ARRAY_MACRO names. The row's run routes
# signals up to M6 and brings its supply out on horizontal M6 straps, so its
# abstract leaves M7 free. This grid adds vertical M7 straps over the whole
# core and drops them onto the rows' M6 straps. The standard cells and the
# RAM macros get the same grid as the other runs: M1 and M2 rails, M5 and M6
# straps, and M4 to M5 at the macros.

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Core: rails, M5 and M6 straps, and M7 straps for the rows
define_pdn_grid -name {core} -voltage_domains {CORE}
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}
add_pdn_connect -grid {core} -layers {M6 M7}

# Rows: the core's M7 straps land on the row's M6 supply straps
define_pdn_grid -name {rows} -voltage_domains {CORE} -macro -cells [list $::env(PNR_ARRAY_MACRO)] \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {rows} -layers {M6 M7}

# RAM macros, pins on M4, in either orientation
define_pdn_grid -name {rams} -voltage_domains {CORE} -macro -default \
  -orient {R0 R180 MX MY R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {rams} -layers {M4 M5}
