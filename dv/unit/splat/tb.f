+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_fifo.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/splat/dgs_splat_pkg.sv
../../../rtl/splat/dgs_splat_lookup.sv
../../../rtl/splat/dgs_splat_queue.sv
../../../rtl/splat/dgs_splat_fetch.sv
tb_splat.sv
splat_queue_watch.sv
