+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_delay.sv
../../../rtl/common/dgs_valid_delay.sv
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
../../../rtl/fp/dgs_fp16_to_fp32.sv
../../../rtl/fp/dgs_fp32_to_fp16.sv
../../../rtl/fp/dgs_fp32_to_fix.sv
../../../rtl/fp/dgs_fix_to_fp32.sv
tb_fp.sv
tb_fp_sweep.sv
