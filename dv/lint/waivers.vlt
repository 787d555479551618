// =============================================================================
// waivers.vlt : Verilator lint waivers with their reasons
// =============================================================================
`verilator_config

// xing_tag keeps the wrap bit and the low slot bits, so the crossing
// sequence and the upper slot bits are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*/dmp_pkg.sv" -match "*'xing'*"

// The matrix size is kept in the cluster finder package for the testbenches.
// The RTL works on D and GROW, whose widths span the matrix exactly.
lint_off -rule UNUSEDPARAM -file "*/dmp_cf_pkg.sv" -match "*'NUM_COLUMNS'*"
lint_off -rule UNUSEDPARAM -file "*/dmp_cf_pkg.sv" -match "*'NUM_ROWS'*"

// The record field functions take a whole record and read one or two fields.
lint_off -rule UNUSEDSIGNAL -file "*/dmp_cf_pkg.sv" -match "*'rec'*"

// The ring slot of a crossing is the low bits of its BCID. The slot function
// takes the whole BCID, so its upper bits are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*/dmp_tt_pkg.sv" -match "*'xing'*"
