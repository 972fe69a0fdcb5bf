`verilator_config
// Reasons are given per waiver.

// The synchronized reset drives every asynchronous reset of the block and also
// the disable condition of the assertions, which Verilator counts as a
// synchronous use of the same flop.
lint_off -rule SYNCASYNCNET -file "*rtl/common/dgs_rst_sync.sv"

// A lane row takes its reset from a release register of the array, whose
// simulation model masks the register with the port's reset (see
// rtl/common/dgs_rst_stage.sv), so the row's reset input is logic there and
// its assertions' disable condition counts as its synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/raster/dgs_raster_row.sv" -match "*rst_ni*"
