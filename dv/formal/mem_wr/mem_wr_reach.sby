[options]
mode cover
vcd off
depth 9

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS dgs_pkg.sv dgs_ram_pkg.sv dgs_fifo.sv dgs_ram_1r1w.sv dgs_ram_macro_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dgs_mem_arb.sv dgs_mem_wr.sv mem_wr_formal.sv --top mem_wr_formal
prep -top mem_wr_formal
memory_map
setundef -zero -init
techmap -map +/techmap.v t:$shiftx
setundef -anyseq

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_ram_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/common/dgs_ram_macro_1r1w.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/macros/fakeregfile_32x46.sv
../../../rtl/mem/dgs_mem_arb.sv
../../../rtl/mem/dgs_mem_wr.sv
mem_wr_formal.sv
