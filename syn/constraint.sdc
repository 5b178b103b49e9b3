# Kullu-AVC core clock and port constraints (ASAP7, picoseconds)
set clk_period 2604
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.10 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min 0

create_clock -name clk -period $clk_period [get_ports clk_i]

# Port delays. The registers driving our inputs hang off the same clock tree, so the
# minimum input delay allows one insertion delay plus clock-to-Q. With 0 there, every
# input-to-register path counts the whole tree as a hold violation.
set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The reset pin is asynchronous. Its release is retimed by kul_reset_sync, and the
# recovery and removal checks from that synchronizer are timed as usual.
set_false_path -from [get_ports rst_ni]
