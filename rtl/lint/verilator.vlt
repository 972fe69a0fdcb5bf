`verilator_config
// Reasons are given per waiver.
