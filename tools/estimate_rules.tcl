# =============================================================================
# estimate_rules.tcl : wire estimates from the extraction rules
# =============================================================================

# Without extraction rules laypnr estimates parasitics from set_wire_rc and
# set_layer_rc alone (EST-0322) and places a deep clock tree late. -flow
# keeps the rules in force over the platform's setRC.tcl.

if { ![info exists ::env(RCX_RULES)] || ![file readable $::env(RCX_RULES)] } {
  error "estimate_rules: RCX_RULES does not name a readable rules file"
}
set_extraction_rules_file -flow $::env(RCX_RULES)
puts "estimate_rules: estimates follow $::env(RCX_RULES)"
