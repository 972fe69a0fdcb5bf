+incdir+common
+incdir+top
pkg/dgs_pkg.sv
binner/dgs_binner_pkg.sv
front/dgs_front_pkg.sv
common/dgs_fifo.sv
-F common/dgs_ram.f
common/dgs_ram_1rw.sv
common/dgs_ram_1r1w.sv
common/dgs_rst_sync.sv
common/dgs_rst_stage.sv
common/dgs_delay.sv
common/dgs_valid_delay.sv
fp/dgs_fp_round.sv
fp/dgs_fp_rcp_table.sv
fp/dgs_fp_rsqrt_table.sv
fp/dgs_fp_rsqrt_core.sv
fp/dgs_fp32_add.sv
fp/dgs_fp32_mul.sv
fp/dgs_fp32_madd.sv
fp/dgs_fp32_cmp.sv
fp/dgs_fp32_rcp.sv
fp/dgs_fp32_rsqrt.sv
fp/dgs_fp32_sqrt.sv
fp/dgs_fp16_to_fp32.sv
fp/dgs_fp32_to_fp16.sv
fp/dgs_fp32_to_fix.sv
fp/dgs_fix_to_fp32.sv
raster/dgs_raster_pkg.sv
raster/dgs_exp_table.sv
raster/dgs_raster_scale.sv
raster/dgs_raster_setup.sv
raster/dgs_raster_lane.sv
raster/dgs_raster_row.sv
raster/dgs_raster_feed.sv
raster/dgs_raster_port.sv
raster/dgs_raster_ctrl.sv
raster/dgs_raster_drain.sv
raster/dgs_raster_out.sv
ctrl/dgs_ctrl_axil.sv
ctrl/dgs_ctrl_regs.sv
ctrl/dgs_ctrl_check.sv
ctrl/dgs_ctrl_queue.sv
ctrl/dgs_ctrl_seq.sv
ctrl/dgs_ctrl_perf.sv
ctrl/dgs_ctrl.sv
mem/dgs_mem_arb.sv
mem/dgs_mem_rob.sv
mem/dgs_mem_rd.sv
mem/dgs_mem_wr.sv
mem/dgs_mem_port.sv
front/dgs_front_outbuf.sv
front/dgs_project_world.sv
front/dgs_project_view.sv
front/dgs_project_cov.sv
front/dgs_sh_basis.sv
front/dgs_fetch.sv
front/dgs_project.sv
front/dgs_sh.sv
binner/dgs_binner_delay.sv
binner/dgs_binner_recip.sv
binner/dgs_binner_sqrt.sv
binner/dgs_binner_cover_row.sv
binner/dgs_binner_cover.sv
binner/dgs_binner_pack.sv
binner/dgs_binner_join.sv
binner/dgs_binner_recwr.sv
binner/dgs_binner_count.sv
binner/dgs_binner_plan.sv
binner/dgs_binner_table.sv
binner/dgs_binner_readback.sv
binner/dgs_binner_wcb.sv
binner/dgs_binner_scatter.sv
binner/dgs_binner.sv
sorter/dgs_sorter_pkg.sv
sorter/dgs_sorter_seq.sv
sorter/dgs_sorter_merge_core.sv
sorter/dgs_sorter_run_buffer.sv
sorter/dgs_sorter_merge4.sv
sorter/dgs_sorter_merge_node.sv
sorter/dgs_sorter_merger.sv
sorter/dgs_sorter_run_writer.sv
sorter/dgs_sorter_spill.sv
sorter/dgs_sorter_load.sv
sorter/dgs_sorter.sv
splat/dgs_splat_pkg.sv
splat/dgs_splat_lookup.sv
splat/dgs_splat_queue.sv
splat/dgs_splat_fetch.sv
raster/dgs_raster.sv
writer/dgs_writer_format.sv
writer/dgs_tile_writer.sv
top/dgs_top.sv
