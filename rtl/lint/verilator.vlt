`verilator_config
// Reasons are given per waiver.

// The synchronized reset drives every asynchronous reset of the block and also
// the disable condition of the assertions, which Verilator counts as a
// synchronous use of the same flop.
lint_off -rule SYNCASYNCNET -file "*rtl/common/dgs_rst_sync.sv"
