`verilator_config
// Line coverage of the testbench is not counted, so it is not collected either
coverage_off -file "*dv/top/tb_top.sv"
coverage_off -file "*dv/top/dgs_tb_pkg.sv"
coverage_off -file "*dv/top/tb_top_*.svh"
