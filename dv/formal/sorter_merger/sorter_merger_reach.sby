[options]
mode cover
vcd off
depth 19

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS dgs_pkg.sv dgs_sorter_pkg.sv dgs_fifo.sv dgs_sorter_merge_node.sv dgs_sorter_merger.sv sorter_merger_formal.sv --top sorter_merger_formal
prep -top sorter_merger_formal
memory_map
setundef -zero -init

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/sorter/dgs_sorter_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/sorter/dgs_sorter_merge_node.sv
../../../rtl/sorter/dgs_sorter_merger.sv
sorter_merger_formal.sv
