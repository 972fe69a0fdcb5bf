-F rtl.f
binner_ref_pkg.sv
splat_gen_pkg.sv
binner_props.sv
tb_binner.sv
