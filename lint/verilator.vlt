`verilator_config
// Lint waivers

// The synchronizer's first flop is reset asynchronously and feeds the second as data, by design
lint_off -rule SYNCASYNCNET -file "*/cpr_reset_sync.sv"

// The layout configuration is read only by the layout build
lint_off -rule UNUSEDPARAM -file "*/cpr_pkg.sv" -match "*CPR_CFG_LAYOUT*"
