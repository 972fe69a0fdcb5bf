+incdir+../../../rtl/common
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1rw.sv
../../../rtl/common/dgs_ram_1r1w.sv
tb_ram_check.sv
tb_ram.sv
