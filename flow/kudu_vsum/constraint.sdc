# kudu_vsum timing constraints (ASAP7, time unit ps): 500 MHz, delays on all ports.
current_design kudu_vsum

set clk_period 2000
# Inputs and outputs are registered at both ends; a fifth of the period each way
# leaves the rest to the wire and the neighbour's flop.
set io_delay [expr {$clk_period * 0.2}]
# Hold at the ports: an input may change right at the clock edge (a driving
# flop's clock-to-output counted as zero), and the receiving flop of an output
# needs the data held for its hold time after the edge (ASAP7 DFF hold at the
# slow corner is under 30 ps for data and clock slews up to 40 ps).
set in_hold_delay 0
set out_hold_time 30

create_clock -name clk -period $clk_period [get_ports clk_i]

# cfg_i is quasi-static, but the specification (section 7) reads it in the
# boundary cycle and gives it no stable window around that cycle, so its hold
# at the port is timed like any other input's: no timing exception.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_delay -clock clk $data_inputs
set_input_delay -min $in_hold_delay -clock clk $data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min [expr {-$out_hold_time}] -clock clk [all_outputs]

# rst_ni is an asynchronous reset; its removal is timed like a data input.
set_input_delay -max $io_delay -clock clk [get_ports rst_ni]
set_input_delay -min $in_hold_delay -clock clk [get_ports rst_ni]
