+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/front/dgs_front_pkg.sv
tb_front_pkg.sv
../../../rtl/common/dgs_fifo.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/fp/dgs_fp_round.sv
../../../rtl/fp/dgs_fp_rcp_table.sv
../../../rtl/fp/dgs_fp_rsqrt_table.sv
../../../rtl/fp/dgs_fp_rsqrt_core.sv
../../../rtl/fp/dgs_fp32_add.sv
../../../rtl/fp/dgs_fp32_mul.sv
../../../rtl/fp/dgs_fp32_madd.sv
../../../rtl/fp/dgs_fp32_cmp.sv
../../../rtl/fp/dgs_fp32_rcp.sv
../../../rtl/fp/dgs_fp32_rsqrt.sv
../../../rtl/fp/dgs_fp32_sqrt.sv
../../../rtl/fp/dgs_fix_to_fp32.sv
../../../rtl/fp/dgs_fp16_to_fp32.sv
../../../rtl/common/dgs_delay.sv
../../../rtl/common/dgs_valid_delay.sv
../../../rtl/front/dgs_front_outbuf.sv
../../../rtl/front/dgs_fetch.sv
../../../rtl/front/dgs_project_world.sv
../../../rtl/front/dgs_project_view.sv
../../../rtl/front/dgs_project_cov.sv
../../../rtl/front/dgs_project.sv
../../../rtl/front/dgs_sh_basis.sv
../../../rtl/front/dgs_sh.sv
tb_front.sv
