+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/binner/dgs_binner_pkg.sv
../../../rtl/binner/dgs_binner_delay.sv
../../../rtl/binner/dgs_binner_recip.sv
../../../rtl/binner/dgs_binner_sqrt.sv
../../../rtl/binner/dgs_binner_cover_row.sv
../../../rtl/binner/dgs_binner_cover.sv
binner_ref_pkg.sv
splat_gen_pkg.sv
tb_binner_cover.sv
