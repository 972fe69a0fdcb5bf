`verilator_config
// The testbench reads whole 32-bit registers and DPI int results and uses single fields of them
lint_off -rule UNUSEDSIGNAL -file "*/dv/top/*"
// The memory model samples the reset at the clock, as an interconnect would, and the reset check
// watches its asynchronous edge
lint_off -rule SYNCASYNCNET -file "*/dv/top/tb_top.sv"
