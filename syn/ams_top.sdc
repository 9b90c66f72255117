# Amidships-MCU timing constraints: one core clock at 400 MHz
set clock_period 2500

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# Hold is checked with less uncertainty than setup
# A hold check compares one clock edge with itself, so jitter cancels, and
# after clock tree synthesis the skew is in the propagated clock.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Every chip port but the clock
# The AXI interconnect and the debug module run on clk_i and take 60 % of the
# cycle outside the chip, which leaves us 40 % on each chip port. The 5 %
# minimum stands for their fastest flop and wire. The interrupt lines are
# asynchronous and reach only the first flop of their synchronizers. They
# keep the chip budget, which bounds the wire to that flop, because a false
# path on them left the whole chip 172 ps slower out of synthesis.
set outside_max [expr {$clock_period * 0.6}]
set outside_min [expr {$clock_period * 0.05}]
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $outside_max -clock core_clk $inputs
set_input_delay -min $outside_min -clock core_clk $inputs
set_output_delay -max $outside_max -clock core_clk [all_outputs]
set_output_delay -min $outside_min -clock core_clk [all_outputs]

# Timing exception on the resets
# rst_ni and core_rst_ni reach only the reset control, which takes rst_ni to
# the clear pins of a reset synchronizer and core_rst_ni to the data pin of a
# two-flop synchronizer. Their edges bear no relation to clk_i, so no path
# from them is timed. Every reset inside the chip comes from a flop, and its
# release is timed like data.
set_false_path -from [get_ports {rst_ni core_rst_ni}]
