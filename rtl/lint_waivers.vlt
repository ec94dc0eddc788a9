// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Every module includes the whole shared definitions file, so most of its
// localparams are unused in any one module.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"
