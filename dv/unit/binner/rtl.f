+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_fifo.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1rw.sv
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/binner/dgs_binner_pkg.sv
../../../rtl/binner/dgs_binner_delay.sv
../../../rtl/binner/dgs_binner_recip.sv
../../../rtl/binner/dgs_binner_sqrt.sv
../../../rtl/binner/dgs_binner_cover_row.sv
../../../rtl/binner/dgs_binner_cover.sv
../../../rtl/binner/dgs_binner_pack.sv
../../../rtl/binner/dgs_binner_join.sv
../../../rtl/binner/dgs_binner_recwr.sv
../../../rtl/binner/dgs_binner_count.sv
../../../rtl/binner/dgs_binner_plan.sv
../../../rtl/binner/dgs_binner_table.sv
../../../rtl/binner/dgs_binner_readback.sv
../../../rtl/binner/dgs_binner_wcb.sv
../../../rtl/binner/dgs_binner_scatter.sv
../../../rtl/binner/dgs_binner.sv
