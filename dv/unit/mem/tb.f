+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_fifo.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/mem/dgs_mem_arb.sv
../../../rtl/mem/dgs_mem_rob.sv
../../../rtl/mem/dgs_mem_rd.sv
../../../rtl/mem/dgs_mem_wr.sv
../../../rtl/mem/dgs_mem_port.sv
mem_props.sv
tb_mem.sv
