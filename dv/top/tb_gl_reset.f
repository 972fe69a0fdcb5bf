+incdir+../../rtl/common
+incdir+../../rtl/top
../../rtl/pkg/dgs_pkg.sv
-F ../../rtl/macros/macros.f
tb_gl_top.sv
tb_gl_reset.sv
