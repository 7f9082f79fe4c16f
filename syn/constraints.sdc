# Timing constraints of the Lourdes-GNSS block (ASAP7, times in ps)

set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays refer to a virtual copy of the clock, which stands for the
# registers beyond the ports. In layout it takes the latency of the clock
# tree, or every input would miss hold by the whole insertion delay.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# Port budgets: 20% of the period outside the block, 20 ps hold margin
set in_ports [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk_io -max [expr {0.2 * $clock_period}] $in_ports
set_input_delay -clock clk_io -min 20 $in_ports
set_output_delay -clock clk_io -max [expr {0.2 * $clock_period}] [all_outputs]
set_output_delay -clock clk_io -min 20 [all_outputs]

# The reset input only reaches the asynchronous pins of the reset
# synchronizer. Layout times it once placement has buffered its net.
set_input_delay -clock clk_io -max [expr {0.2 * $clock_period}] [get_ports rst_ni]
set_input_delay -clock clk_io -min 20 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
