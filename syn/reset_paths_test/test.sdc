# Clock and port delays of the test netlists
create_clock -name core_clk -period 2500 [get_ports clk_i]
set_input_delay 1500 -clock core_clk [get_ports {run_i d_i}]
set_output_delay 1500 -clock core_clk [all_outputs]
