# 480 MHz, the channel rate over five samples per cycle
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

# The uncertainty leaves room for jitter and for the skew that the clock tree
# adds after placement.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# port budgets
# Every unit drives its outputs from a register and registers the stop of each
# elastic buffer, so a port path is one register and the wire to the
# neighbouring unit. The maximum takes 30% of the cycle for that register and
# wire. The minimum input delay is the fast clock-to-output of such a register,
# and the negative minimum output delay is the hold time of the register that
# captures the output.
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min -10

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# engine clock enable
# clock_en of a detector engine comes from its own enable register in the
# detector, with no logic after it, so it has the budget of a register and the
# wire. It is checked at the engine's clock gate, which sits at the root of the
# engine's tree, so unlike the other inputs it gains no insertion delay.
set clock_enables [get_ports -quiet clock_en]
if {[llength $clock_enables] > 0} {
  set_input_delay -clock clk -max $input_max $clock_enables
  set_input_delay -clock clk -min $input_min $clock_enables
}

# reset synchronizer
# The full design takes rst_n without a clock and deasserts it through its
# reset synchronizer, so the path from the port into the synchronizer is not
# timed. A unit gets rst_n from that synchronizer, and its reset is timed.
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
