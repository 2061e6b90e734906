# =============================================================================
# pdn.tcl : power grid of the core and the RAM macros
# =============================================================================

# -----------------------------------------------------------------------------
# Nets
# -----------------------------------------------------------------------------
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------
# Cell rails on M1 are doubled on M2 and tied up to vertical straps on M5 and
# horizontal straps on M6, which carry the block's supply pins.
define_pdn_grid -name core -voltage_domains CORE -pins M6

add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54  -offset 0     -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54  -offset 0     -followpins
add_pdn_stripe -grid core -layer M5 -width 0.12  -pitch 10.8  -offset 0.300 -spacing 0.072
add_pdn_stripe -grid core -layer M6 -width 0.288 -pitch 10.8  -offset 0.513 -spacing 0.096

add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# -----------------------------------------------------------------------------
# RAM macro grid
# -----------------------------------------------------------------------------
# The macros bring their supply out as M4 stripes. The rails stop at the
# halo and the core's M5 straps pass over the macro and drop onto its pins.
define_pdn_grid -name ram -voltage_domains CORE -macro \
  -cells fakeram7_2048x39 -halo {2.0 2.0 2.0 2.0}

add_pdn_connect -grid ram -layers {M4 M5}
