[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -G Groups=2 dgs_pkg.sv dgs_ram_pkg.sv dgs_fifo.sv dgs_ram_1r1w.sv dgs_sorter_merge_core.sv dgs_sorter_run_buffer.sv dgs_sorter_merge4.sv sorter_merge4_empty.sv --top sorter_merge4_empty
prep -top sorter_merge4_empty
memory_map
opt -full

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_ram_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/sorter/dgs_sorter_merge_core.sv
../../../rtl/sorter/dgs_sorter_run_buffer.sv
../../../rtl/sorter/dgs_sorter_merge4.sv
sorter_merge4_empty.sv
