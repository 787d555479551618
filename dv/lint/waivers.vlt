// =============================================================================
// waivers.vlt : Verilator lint waivers with their reasons
// =============================================================================
`verilator_config

// xing_tag keeps the wrap bit and the low slot bits, so the crossing
// sequence and the upper slot bits are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*/dmp_pkg.sv" -match "*'xing'*"
