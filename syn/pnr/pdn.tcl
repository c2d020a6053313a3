# Power grid of a unit's layout on ASAP7 (PDN_TCL of syn/pnr/config.mk).
#
# The standard-cell grid is the platform's: M1 and M2 rails along the rows, M5 and M6 stripes,
# connected M1-M2, M2-M5 and M5-M6. The fakeram and fakeregfile macros have their power pins
# on M4 and block M1 to M4, so the core grid's lower layers stop at their halo. The macro grids
# add M5 stripes of their own across each macro and connect M4-M5 and M5-M6, which carries the
# macro's M4 pins up to the core grid's M6 stripes; without them the power check finds the
# macros' VDD and VSS unconnected.

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard-cell grid.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} \
    -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} \
    -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Macro grids, one per group of orientations (only when the unit has macros).
if {[llength [find_macros]] > 0} {
  foreach {name orients} {
    macro_grid_r0 {R0 R180 MX MY}
    macro_grid_r90 {R90 R270 MXR90 MYR90}
  } {
    define_pdn_grid -name $name -voltage_domains {CORE} -macro -orient $orients \
        -halo {2.0 2.0 2.0 2.0} -default
    add_pdn_stripe -grid $name -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
        -offset {1.0}
    add_pdn_connect -grid $name -layers {M4 M5}
    add_pdn_connect -grid $name -layers {M5 M6}
  }
}
