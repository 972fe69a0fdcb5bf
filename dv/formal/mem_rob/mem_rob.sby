[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS dgs_pkg.sv dgs_ram_pkg.sv dgs_fifo.sv dgs_ram_1r1w.sv dgs_mem_rob.sv mem_rob_formal.sv --top mem_rob_formal
prep -top mem_rob_formal
memory_map
opt -full

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_ram_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/mem/dgs_mem_rob.sv
mem_rob_formal.sv
