`verilator_config
// Lint waivers of the equalizer's builds, on top of verilator.vlt

// The equalizer reuses the engine's leaf modules, which bring the engine's package with constants it never reads
lint_off -rule UNUSEDPARAM -file "*/cpr_pkg.sv"

// The layout configuration is read only by the layout build
lint_off -rule UNUSEDPARAM -file "*/cpr_eq_pkg.sv" -match "*CPR_EQ_CFG_LAYOUT*"
