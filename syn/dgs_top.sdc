# ASAP7 library time unit is the picosecond
set clock_period 2080
set io_max 600
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [remove_from_collection [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset input goes straight to the synchronizer's asynchronous pins
set_input_delay -clock clk -max $io_max [get_ports rst_ni]
set_input_delay -clock clk -min $io_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
