[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -G SortEntries=16 -G MaxKeys=9 -G ValueW=4 dgs_pkg.sv dgs_sorter_pkg.sv dgs_fifo.sv dgs_sorter_merge_node.sv dgs_sorter_merger.sv sorter_scratch_merge_formal.sv --top sorter_scratch_merge_formal
prep -top sorter_scratch_merge_formal
memory_map
setundef -zero -init

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/sorter/dgs_sorter_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/sorter/dgs_sorter_merge_node.sv
../../../rtl/sorter/dgs_sorter_merger.sv
sorter_scratch_merge_formal.sv
