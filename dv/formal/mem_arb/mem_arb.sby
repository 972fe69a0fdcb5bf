[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS dgs_pkg.sv dgs_mem_arb.sv mem_arb_formal.sv --top mem_arb_formal
prep -top mem_arb_formal

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/mem/dgs_mem_arb.sv
mem_arb_formal.sv
