../../../rtl/binner/dgs_binner_pkg.sv
tb_binner_fix.sv
