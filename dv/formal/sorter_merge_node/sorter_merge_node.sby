[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS dgs_pkg.sv dgs_fifo.sv dgs_sorter_merge_node.sv sorter_merge_node_formal.sv --top sorter_merge_node_formal
prep -top sorter_merge_node_formal

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/sorter/dgs_sorter_merge_node.sv
sorter_merge_node_formal.sv
