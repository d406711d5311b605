# power grid of a parent with laid-out blocks as macros

add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name CORE -power VDD -ground VSS

# standard cells
define_pdn_grid -name parent -voltage_domains CORE -pins M6
add_pdn_ring -grid parent -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} -core_offset {0.504}
add_pdn_stripe -grid parent -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid parent -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid parent -layer M5 -width 0.12 -spacing 0.072 -pitch 2.16 -offset 1.50 \
  -extend_to_core_ring
add_pdn_stripe -grid parent -layer M6 -width 0.288 -spacing 0.096 -pitch 4.32 -offset 1.504 \
  -extend_to_core_ring
add_pdn_connect -grid parent -layers {M1 M2}
add_pdn_connect -grid parent -layers {M2 M5}
add_pdn_connect -grid parent -layers {M5 M6}

# laid-out blocks, reached at their M5 pins
set blocks {}
set rams {}
foreach instance [find_macros] {
  set master [[$instance getMaster] getName]
  if {[lsearch -exact $::env(PNR_BLOCK_NAMES) $master] >= 0} {
    if {[lsearch -exact $blocks $master] < 0} { lappend blocks $master }
  } elseif {[lsearch -exact $rams $master] < 0} {
    lappend rams $master
  }
}
if {[llength $blocks]} {
  define_pdn_grid -macro -cells $blocks -halo {2 2 2 2} -voltage_domains CORE -name blocks
  add_pdn_connect -grid blocks -layers {M5 M6}
}

# RAM macros, reached at their M4 pins
if {[llength $rams]} {
  define_pdn_grid -macro -cells $rams -orient {R0 R180 MX MY} -halo {2 2 2 2} -voltage_domains CORE \
    -name rams
  add_pdn_connect -grid rams -layers {M4 M5}
  define_pdn_grid -macro -cells $rams -orient {R90 R270 MXR90 MYR90} -halo {2 2 2 2} \
    -voltage_domains CORE -name rams_turned
  add_pdn_connect -grid rams_turned -layers {M4 M5}
}
