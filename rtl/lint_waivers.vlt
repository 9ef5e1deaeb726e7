// ============================================================================
// lint_waivers.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// ---- PDK models -------------------------------------------------------------

lint_off -file "*/ihp-sg13g2/libs.ref/*"                     // SRAM and cell models of the PDK, not project RTL
lint_off -rule SPECIFYIGN -file "*/ihp-sg13g2/libs.ref/*"    // timing checks of the same models

// ---- Shared library ---------------------------------------------------------

// With more than four identical ECC RAM wrappers kept as one shared module, the lint
// reports the coders' own check_bits function as hiding the wrapper's. Each function
// is local to its module, so nothing is hidden.
lint_off -rule VARHIDDEN -file "*/lib/brn_secded_*.v" -match "*check_bits*"
