+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/fp/dgs_fp_round.sv
../../../rtl/fp/dgs_fp32_add.sv
../../../rtl/fp/dgs_fp32_mul.sv
../../../rtl/raster/dgs_raster_pkg.sv
../../../rtl/common/dgs_delay.sv
../../../rtl/common/dgs_valid_delay.sv
../../../rtl/common/dgs_rst_stage.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/raster/dgs_exp_table.sv
../../../rtl/raster/dgs_raster_scale.sv
../../../rtl/raster/dgs_raster_setup.sv
../../../rtl/raster/dgs_raster_lane.sv
../../../rtl/raster/dgs_raster_row.sv
../../../rtl/raster/dgs_raster_feed.sv
../../../rtl/raster/dgs_raster_port.sv
../../../rtl/raster/dgs_raster_ctrl.sv
../../../rtl/raster/dgs_raster_drain.sv
../../../rtl/raster/dgs_raster_out.sv
../../../rtl/raster/dgs_raster.sv
tb_raster.sv
