+define+DGS_GATE_LEVEL
+define+DGS_LANES=64
+define+DGS_SORT_ENTRIES=1024
+incdir+../../rtl/common
+incdir+../../rtl/top
+incdir+.
../../rtl/pkg/dgs_pkg.sv
-F ../../rtl/macros/macros.f
tb_gl_top.sv
dgs_tb_pkg.sv
tb_top.sv
