# Power grid of a unit with blocks

# Supply pins
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Rows and straps as on the platform, with M7 straps that cross the blocks
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# Blocks, from their M6 straps up to M7
define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $::env(LAYOUT_BLOCKS) \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {blocks} -layers {M6 M7}

# RAM macros, from M4 to M5, where the unit has any beside its blocks
set rams 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [$master getName] ni $::env(LAYOUT_BLOCKS)} {
    incr rams
  }
}
if {$rams > 0} {
  define_pdn_grid -name {rams} -voltage_domains {CORE} -macro -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_connect -grid {rams} -layers {M4 M5}
}
