# =============================================================================
# estimate_rules.tcl : wire estimates from the extraction rules
# =============================================================================

# Without extraction rules laypnr estimates wires from set_wire_rc and
# set_layer_rc alone (EST-0322). In the receive buffers that put the clock at
# the registers 108 ps (BC) to 138 ps (WC) later on the global routes than
# the routed and extracted tree, so hold repair padded the input ports for a
# clock that routing does not give, and the padding took setup from their
# paths. With the rules of the final extraction the estimates come within a
# few ps of it. -flow keeps them in force over the platform's setRC.tcl.

if { ![info exists ::env(RCX_RULES)] || ![file readable $::env(RCX_RULES)] } {
  error "estimate_rules: RCX_RULES does not name a readable rules file"
}
set_extraction_rules_file -flow $::env(RCX_RULES)
puts "estimate_rules: estimates follow $::env(RCX_RULES)"
