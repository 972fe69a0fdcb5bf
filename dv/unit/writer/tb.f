+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_fifo.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/fp/dgs_fp_round.sv
../../../rtl/fp/dgs_fp32_add.sv
../../../rtl/fp/dgs_fp32_mul.sv
../../../rtl/fp/dgs_fp32_madd.sv
../../../rtl/fp/dgs_fp_rcp_table.sv
../../../rtl/fp/dgs_fp32_rcp.sv
../../../rtl/fp/dgs_fp32_to_fp16.sv
../../../rtl/common/dgs_delay.sv
../../../rtl/common/dgs_valid_delay.sv
../../../rtl/writer/dgs_writer_format.sv
../../../rtl/writer/dgs_tile_writer.sv
tb_writer.sv
