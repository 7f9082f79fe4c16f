# Timing constraints of the Lourdes-GNSS block (ASAP7, times in ps)

set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]
# Hold margin of 50 ps on every check. Extraction has one RC corner and the
# RAM macros one Liberty view, so this is all that covers on-chip variation.
set hold_margin 50
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold $hold_margin [get_clocks clk]

# Port delays count from the clock at one register of the block. Behind a
# clock tree that is its arrival at each corner, as for a neighbour on the
# same tree. Timed from the ideal edge instead, every input would miss hold
# by the insertion delay of the slow corner.
set reference [lindex [all_registers -clock_pins] 0]

# Port budgets, 20% of the period outside the block
set input_min_delay 20
set in_ports [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -reference_pin $reference -max [expr {0.2 * $clock_period}] $in_ports
set_input_delay -clock clk -reference_pin $reference -min $input_min_delay $in_ports
set_output_delay -clock clk -reference_pin $reference -max [expr {0.2 * $clock_period}] [all_outputs]

# Every input check takes its data to change 20 ps after the edge, so an
# output must hold until 20 ps plus the hold margin (70 ps) after its own
# edge. The margin covers the skew between the reference registers of two
# units, which the unit layouts do not see. The uncertainty on this check
# covers only the variation inside the unit, as on any other path.
set_output_delay -clock clk -reference_pin $reference -min [expr {-($hold_margin + $input_min_delay)}] [all_outputs]

# The reset input only reaches the asynchronous pins of the reset
# synchronizer. Layout times it once placement has buffered its net.
set_input_delay -clock clk -reference_pin $reference -max [expr {0.2 * $clock_period}] [get_ports rst_ni]
set_input_delay -clock clk -reference_pin $reference -min $input_min_delay [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
