# Block constraints for sandflat-jf

# Clock: one 480 MHz domain
set clk_port_name clk
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports $clk_port_name]
# Setup keeps room for jitter and skew, hold for skew alone
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Reset before layout
# The synchronous reset rst_n reaches every register of a unit with no buffer
# until placement builds its tree, so its paths are left untimed here. The
# layout takes this exception back before clock-tree synthesis (see
# syn/reset_timing.tcl) and times rst_n like any other input from then on.
set_false_path -from [get_ports rst_n]

# Input delays
# Every input is launched by a flip-flop of a neighbouring block on the same
# clock and crosses a short wire, so it may use a quarter of the period.
# That flip-flop hangs on the same clock tree as ours (70 ps to 140 ps deep
# after clock-tree synthesis), so no input changes earlier than a twentieth
# of the period after the ideal edge.
set_input_delay -max [expr {0.25 * $clk_period}] -clock clk $data_inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $data_inputs

# Output delays
# Every output is captured by a flip-flop of a neighbouring block, which
# keeps a quarter of the period for its wire and setup time. The minimum
# is the wire delay less that flip-flop's hold time.
set_output_delay -max [expr {0.25 * $clk_period}] -clock clk $data_outputs
set_output_delay -min 20 -clock clk $data_outputs

# Port drive and load
# A two-stage buffer drives every input and each output sees about four
# flip-flop inputs plus wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
