+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/binner/dgs_binner_delay.sv
tb_binner_delay.sv
