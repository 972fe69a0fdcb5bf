[options]
mode cover
vcd off
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS dgs_pkg.sv dgs_sorter_pkg.sv dgs_ram_pkg.sv dgs_fifo.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dgs_ram_macro_1r1w.sv dgs_ram_1r1w.sv dgs_sorter_run_writer.sv sorter_run_writer_formal.sv --top sorter_run_writer_formal
prep -top sorter_run_writer_formal
memory_map
setundef -zero -init

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/sorter/dgs_sorter_pkg.sv
../../../rtl/common/dgs_ram_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/macros/fakeregfile_32x46.sv
../../../rtl/common/dgs_ram_macro_1r1w.sv
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/sorter/dgs_sorter_run_writer.sv
sorter_run_writer_formal.sv
