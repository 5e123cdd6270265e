set clock_period 1667
set input_max 500
set input_min 50
set output_max 500
set output_min -50

# clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 40 [get_clocks clk_i]
set_clock_uncertainty -hold 10 [get_clocks clk_i]

# port budget
# Port delays count from the clock as it reaches a register of the block, not
# from the clock port. After clock tree synthesis the inputs and the outputs then
# carry the same insertion delay, at each corner and for setup and hold, and the
# neighbour on the other side of the port is taken to have a tree like this one.
# The tree is balanced, so the first register in name order stands for the rest.
set data_inputs [all_inputs -no_clocks]
set register_clocks [lsort -index 0 [lmap pin [all_registers -clock_pins] {list [get_full_name $pin] $pin}]]
set clock_reference [lindex $register_clocks 0 1]
set_input_delay -max $input_max -clock clk_i -reference_pin $clock_reference $data_inputs
set_input_delay -min $input_min -clock clk_i -reference_pin $clock_reference $data_inputs
set_output_delay -max $output_max -clock clk_i -reference_pin $clock_reference [all_outputs]
set_output_delay -min $output_min -clock clk_i -reference_pin $clock_reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The raw reset and the test enable exist only at the top. The reset asserts
# asynchronously and its release is retimed by the two-flop reset synchronizer,
# so only the synchronized reset is timed.
if {[llength [get_ports -quiet test_en_i]] > 0} {
  set_false_path -from [get_ports rst_ni]

  # Scan mode is not signed off here, so the test enable is held at its
  # mission-mode value.
  set_case_analysis 0 [get_ports test_en_i]
}

# The Q-Channel request is asynchronous by protocol and is sampled by a
# two-flop synchronizer, so no path from the port is timed.
if {[llength [get_ports -quiet qreqn_i]] > 0} {
  set_false_path -from [get_ports qreqn_i]
}
