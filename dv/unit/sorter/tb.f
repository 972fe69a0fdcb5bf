+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_fifo.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1rw.sv
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/sorter/dgs_sorter_pkg.sv
../../../rtl/sorter/dgs_sorter_seq.sv
../../../rtl/sorter/dgs_sorter_merge_core.sv
../../../rtl/sorter/dgs_sorter_run_buffer.sv
../../../rtl/sorter/dgs_sorter_merge4.sv
../../../rtl/sorter/dgs_sorter_merge_node.sv
../../../rtl/sorter/dgs_sorter_merger.sv
../../../rtl/sorter/dgs_sorter_run_writer.sv
../../../rtl/sorter/dgs_sorter_spill.sv
../../../rtl/sorter/dgs_sorter_load.sv
../../../rtl/sorter/dgs_sorter.sv
sorter_props.sv
tb_sorter.sv
