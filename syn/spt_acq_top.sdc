# Constraints of spt_acq_top

# Check the units, those of the slow-corner cell libraries
set_units -time ps -capacitance fF

# Create the clock
# 384 MHz, ten cycles a sample at 38.4 Msps
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Select the data ports
# Until placement only data pins are timed, because rst_n is unbuffered until then.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

# Budget the inputs
# max 40%: the sending block is left 40% of the period for its clock-to-output and wire
set_input_delay -max [expr {0.4 * $clock_period}] -clock clk $data_inputs
# min 0: the sender may change its output at the clock edge, the strictest case for hold
set_input_delay -min 0 -clock clk $data_inputs

# Budget the outputs
# max 40%: the receiving block keeps 40% of the period for its logic and setup
set_output_delay -max [expr {0.4 * $clock_period}] -clock clk $data_outputs
# min 0: the receiving register needs its data held no longer than the clock edge
set_output_delay -min 0 -clock clk $data_outputs

# Model the neighbours
# A small buffer drives each input, and each output drives four buffer inputs (0.51 fF each).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Time the reset once it is buffered
# Layout sets spt_reset_buffered and reads this file again before the clock tree, after
# placement has buffered rst_n; the reset then takes the budget and driver of a data input.
if {[info exists ::spt_reset_buffered]} {
  set reset_input [get_ports rst_n]
  set_input_delay -max [expr {0.4 * $clock_period}] -clock clk $reset_input
  set_input_delay -min 0 -clock clk $reset_input
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_input
}
