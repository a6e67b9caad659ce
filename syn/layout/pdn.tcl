# Power grid of a unit: rails on M1 and M2, straps on M5 and M6, macros fed
# from the M5 straps that cross them

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}

# Macro grid. The rails and their via stacks up to M5 stop a whole halo short
# of each macro, so that no M3 or M4 pad of a stack lands among the M4 wires
# that leave the macro's pins. The straps above still reach the macro's own
# M4 power pins.
set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
set macro_halo [list $halo_x $halo_y $halo_x $halo_y]
define_pdn_grid -name {macros} -voltage_domains {CORE} -macro -default -halo $macro_halo
add_pdn_connect -grid {macros} -layers {M4 M5}
