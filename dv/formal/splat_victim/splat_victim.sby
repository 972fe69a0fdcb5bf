[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . --top splat_victim_harness dgs_pkg.sv dgs_splat_pkg.sv dgs_splat_lookup.sv splat_victim.sv
prep -top splat_victim_harness

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/splat/dgs_splat_pkg.sv
../../../rtl/splat/dgs_splat_lookup.sv
splat_victim.sv
