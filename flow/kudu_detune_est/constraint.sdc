# kudu_detune_est timing constraints (ASAP7, time unit ps): 500 MHz, delays on all ports.
current_design kudu_detune_est

set clk_period 2000
# kudu_llrf's monitor pins come from flops and this block's outputs are flops; a
# fifth of the period each way leaves the rest to the wire and the neighbour.
set io_delay [expr {$clk_period * 0.2}]
# Hold at the ports: an input may change right at the clock edge (a driving
# flop's clock-to-output counted as zero), and the receiving flop of an output
# needs the data held for its hold time after the edge (ASAP7 DFF hold at the
# slow corner is under 30 ps for data and clock slews up to 40 ps).
set in_hold_delay 0
set out_hold_time 30

create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_delay -clock clk $data_inputs
set_input_delay -min $in_hold_delay -clock clk $data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min [expr {-$out_hold_time}] -clock clk [all_outputs]

# rst_ni is an asynchronous reset; its removal is timed like a data input.
set_input_delay -max $io_delay -clock clk [get_ports rst_ni]
set_input_delay -min $in_hold_delay -clock clk [get_ports rst_ni]
