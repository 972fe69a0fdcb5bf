+incdir+../../../rtl/common
../../../rtl/pkg/dgs_pkg.sv
../../../rtl/common/dgs_fifo.sv
-F ../../../rtl/common/dgs_ram.f
../../../rtl/common/dgs_ram_1r1w.sv
../../../rtl/ctrl/dgs_ctrl_axil.sv
../../../rtl/ctrl/dgs_ctrl_regs.sv
../../../rtl/ctrl/dgs_ctrl_check.sv
../../../rtl/ctrl/dgs_ctrl_queue.sv
../../../rtl/ctrl/dgs_ctrl_seq.sv
../../../rtl/ctrl/dgs_ctrl_perf.sv
../../../rtl/ctrl/dgs_ctrl.sv
tb_ctrl.sv
