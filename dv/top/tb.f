-F ../../rtl/dgs_default.f
+incdir+.
dgs_tb_pkg.sv
tb_top.sv
