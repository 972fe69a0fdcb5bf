[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . --top splat_queue_harness dgs_ram_pkg.sv dgs_fifo.sv dgs_ram_1r1w.sv dgs_ram_macro_1r1w.sv dgs_splat_queue.sv splat_queue.sv
prep -top splat_queue_harness

[files]
../../../rtl/common/dgs_assert.svh
../../../rtl/common/dgs_ram_pkg.sv
../../../rtl/common/dgs_fifo.sv
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/common/dgs_ram_macro_1r1w.sv
../../../rtl/splat/dgs_splat_queue.sv
splat_queue.sv
