// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config


// The trigger port is kept in the build without ECG gating (ECG_ON = 0), so
// that both builds have the same ports, and has no reader there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mbt_top.v" -match "*'mbt_ecg_trigger'*"
