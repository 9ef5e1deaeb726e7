// ============================================================================
// lint_waivers.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// ---- PDK models -------------------------------------------------------------

lint_off -file "*/ihp-sg13g2/libs.ref/*"                     // SRAM and cell models of the PDK, not project RTL
lint_off -rule SPECIFYIGN -file "*/ihp-sg13g2/libs.ref/*"    // timing checks of the same models
