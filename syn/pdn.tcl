# =============================================================================
# pdn.tcl : power grid with room at the RAM macro pins
# =============================================================================

# The platform's grid keeps only 2 um clear around each macro, and its macro
# halo cannot be set from the flow, so its rails and straps run beside the pin
# edges. This grid keeps them 6 um from the pin edges and ties the macro rails
# to the M5 straps.

# Supplies
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# Cell rows on M1 and M2, straps on M5 and M6, as on the platform's grid
define_pdn_grid -name core -voltage_domains CORE -pins M6
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width 0.12 -spacing 0.072 -pitch 5.4 -offset 0.300
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# The macros take their supply on M4 from the M5 straps above them. The core
# grid stops 6 um from both side edges, where the signal pins sit on every
# second M4 track, so that no strap or rail stack lies beside them. Above and
# below, the rows begin 2 um away, and the grid may not reach under a row.
define_pdn_grid -name macros -voltage_domains CORE -macro -cells {fake.*} \
  -halo {6.0 2.0 6.0 2.0}
add_pdn_connect -grid macros -layers {M4 M5}
