`verilator_config
// Only the design is counted, so the unit testbenches collect no line coverage. The
// design's files are named through dv/unit/<unit>/../../.., so the patterns name files.
coverage_off -file "*dv/unit/*/tb_*.sv"
coverage_off -file "*dv/unit/*/binner_ref_pkg.sv"
coverage_off -file "*dv/unit/*/splat_gen_pkg.sv"
