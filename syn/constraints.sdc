# Timing constraints of the Lourdes-GNSS block (ASAP7, times in ps)

set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]
# The hold margin between registers is smaller, because behind a clock tree
# the skew is timed and only jitter between branches is left
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays count from the clock at one register of the block. Behind a
# clock tree that is its arrival at each corner, as for a neighbour on the
# same tree. Timed from the ideal edge instead, every input would miss hold
# by the insertion delay of the slow corner.
set reference [lindex [all_registers -clock_pins] 0]

# Port budgets: 20% of the period outside the block, 20 ps hold margin
set in_ports [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -reference_pin $reference -max [expr {0.2 * $clock_period}] $in_ports
set_input_delay -clock clk -reference_pin $reference -min 20 $in_ports
set_output_delay -clock clk -reference_pin $reference -max [expr {0.2 * $clock_period}] [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min 20 [all_outputs]

# The reset input only reaches the asynchronous pins of the reset
# synchronizer. Layout times it once placement has buffered its net.
set_input_delay -clock clk -reference_pin $reference -max [expr {0.2 * $clock_period}] [get_ports rst_ni]
set_input_delay -clock clk -reference_pin $reference -min 20 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
