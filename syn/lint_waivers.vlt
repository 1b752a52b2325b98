// ============================================================================
// lint_waivers.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Packages
// ----------------------------------------------------------------------------
// mvp_pkg holds the register map and formats of every unit, and each unit
// reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/mvp_pkg.sv"

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
// APB4 protection is ignored by the block (Interface, APB4 port table).
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'apb_pprot_i'*"

// The lock bit acts inside the register file only.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'cfg'[202]*"
