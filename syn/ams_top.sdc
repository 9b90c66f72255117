# Amidships-MCU timing constraints: one core clock at 400 MHz
set clock_period 2500

# A unit without clk_i (the PMP check) is timed against the clock as a virtual one
create_clock -name core_clk -period $clock_period [get_ports -quiet clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets as shares of the period
# The AXI interconnect and the debug module run on clk_i and take 60 % of the
# cycle outside the chip, which leaves us 40 % on each chip port. The 5 %
# minimum stands for their fastest flop and wire. The interrupt lines are
# asynchronous and reach only the first flop of their synchronizers. They
# keep the chip budget, which bounds the wire to that flop, because a false
# path on them left the whole chip 172 ps slower out of synthesis. A unit
# laid out alone sees 30 % outside it on its ports to other units, a budget
# rather than the real neighbour, so a path through two units is timed in full
# only by the whole chip's synthesis.
set chip_share_max 0.6
set chip_share_min 0.05
set unit_share_max 0.3
set unit_share_min 0.05

# Unit ports that are chip pins without a register between. The back end's
# ecc_uncorrectable_o is registered in ams_top, so it is a unit port. Only
# the whole chip has both bus ports.
set chip_port_names {s_axi_* m_axi_* irq_i* dbg_* boot_addr_i* hart_id_i* sleep_o*}
set whole_chip [expr {[llength [get_ports -quiet {s_axi_awvalid_i m_axi_awvalid_o}]] == 2}]

set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk_i rst_ni core_rst_ni}]]
set data_outputs [all_outputs]
if {$whole_chip} {
  set chip_inputs $data_inputs
  set chip_outputs $data_outputs
  set unit_inputs {}
  set unit_outputs {}
} else {
  set chip_ports [get_ports -quiet $chip_port_names]
  set chip_inputs {}
  set unit_inputs {}
  foreach port $data_inputs {
    if {[lsearch -exact $chip_ports $port] >= 0} {
      lappend chip_inputs $port
    } else {
      lappend unit_inputs $port
    }
  }
  set chip_outputs {}
  set unit_outputs {}
  foreach port $data_outputs {
    if {[lsearch -exact $chip_ports $port] >= 0} {
      lappend chip_outputs $port
    } else {
      lappend unit_outputs $port
    }
  }
}

# Separate minimum and maximum delays on every data port
foreach {ports share_max share_min kind} [list \
    $chip_inputs $chip_share_max $chip_share_min input \
    $unit_inputs $unit_share_max $unit_share_min input \
    $chip_outputs $chip_share_max $chip_share_min output \
    $unit_outputs $unit_share_max $unit_share_min output] {
  if {[llength $ports] == 0} {
    continue
  }
  set_${kind}_delay -max [expr {$clock_period * $share_max}] -clock core_clk $ports
  set_${kind}_delay -min [expr {$clock_period * $share_min}] -clock core_clk $ports
}

# Resets
# The chip's rst_ni and core_rst_ni reach only the reset control, which
# takes rst_ni to the clear pins of a reset synchronizer and core_rst_ni to
# the data pin of a two-flop synchronizer. Their edges bear no relation to
# clk_i, so no path from them is timed. Inside the chip a unit's rst_ni
# comes from a synchronizer flop, and its release is timed like data.
if {[llength [get_ports -quiet core_rst_ni]] > 0} {
  set_false_path -from [get_ports {rst_ni core_rst_ni}]
} elseif {[llength [get_ports -quiet rst_ni]] > 0} {
  set unit_reset [get_ports rst_ni]
  set_input_delay -max [expr {$clock_period * $unit_share_max}] -clock core_clk $unit_reset
  set_input_delay -min [expr {$clock_period * $unit_share_min}] -clock core_clk $unit_reset
}
