# Amidships-MCU timing constraints: one core clock at 400 MHz
set clock_period 2500
set io_fraction_max 0.6
set io_fraction_min 0.05

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# Both AXI ports, interrupts, debug and configuration are synchronous to clk_i.
# Separate minimum and maximum delays on every data port.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni core_rst_ni}]]
set_input_delay -max [expr {$clock_period * $io_fraction_max}] -clock core_clk $data_inputs
set_input_delay -min [expr {$clock_period * $io_fraction_min}] -clock core_clk $data_inputs
set_output_delay -max [expr {$clock_period * $io_fraction_max}] -clock core_clk [all_outputs]
set_output_delay -min [expr {$clock_period * $io_fraction_min}] -clock core_clk [all_outputs]

# The resets go through reset synchronizers inside; their assertion is asynchronous
set_false_path -from [get_ports {rst_ni core_rst_ni}]
