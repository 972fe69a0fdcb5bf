`verilator_config
// Scoreboard and model state is updated with blocking assignments inside the clocked processes.
lint_off -rule BLKSEQ -file "*tb_front.sv"
// Testbench arithmetic mixes int, longint and packed fields, sized on purpose by the checks.
lint_off -rule WIDTHEXPAND -file "*tb_front*.sv"
lint_off -rule WIDTHTRUNC -file "*tb_front*.sv"
// The reference rounds reals to integers explicitly where it needs to.
lint_off -rule REALCVT -file "*tb_front_pkg.sv"
// Checks read only the payload fields they compare, and the job carries fields of other units.
lint_off -rule UNUSEDSIGNAL -file "*tb_front*.sv"
// Only the front end is elaborated here, so parameters for the other units stay unused.
lint_off -rule UNUSEDPARAM -file "*dgs_pkg.sv"
// The assertion macros disable on the reset that also clears the control flops asynchronously.
lint_off -rule SYNCASYNCNET
