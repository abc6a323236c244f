`verilator_config
// Lint waivers of the compensator's builds, on top of verilator.vlt

// The compensator reuses the engine's leaf modules, which bring the engine's package with constants it never reads
lint_off -rule UNUSEDPARAM -file "*/cpr_pkg.sv"

// The layout configuration is read only by the layout build
lint_off -rule UNUSEDPARAM -file "*/cpr_cd_pkg.sv" -match "*CPR_CD_CFG_LAYOUT*"

// The schedule functions take the whole configuration or a 32-bit table index and read part of it, and the reset
// bank is the same for both transform lengths
lint_off -rule UNUSEDSIGNAL -file "*/cpr_cd_pkg.sv" -match "*unction variable*"
