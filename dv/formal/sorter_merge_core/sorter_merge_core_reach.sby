[options]
mode cover
vcd off
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS dgs_pkg.sv dgs_sorter_merge_core.sv sorter_merge_core_formal.sv --top sorter_merge_core_formal
prep -top sorter_merge_core_formal
setundef -zero -init c:$driver$dut.*
opt -full

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/sorter/dgs_sorter_merge_core.sv
sorter_merge_core_formal.sv
