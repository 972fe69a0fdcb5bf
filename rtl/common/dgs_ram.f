dgs_ram_pkg.sv
-F ../macros/macros.f
dgs_ram_macro_1rw.sv
dgs_ram_macro_1r1w.sv
