set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# The APB and AXI peers sit on the same clock. Their flops leave a third of
# the cycle for the block's input logic and take a third after its outputs.
set inputs  [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -max [expr 0.33 * $clk_period] -clock clk $inputs
set_input_delay  -min 0.3 -clock clk $inputs
set_output_delay -max [expr 0.33 * $clk_period] -clock clk [all_outputs]
set_output_delay -min 0.2 -clock clk [all_outputs]

# Reset is released synchronously by the SoC reset controller, which is timed
# like any other input.
set_input_delay  -max [expr 0.33 * $clk_period] -clock clk [get_ports rst_ni]
set_input_delay  -min 0.3 -clock clk [get_ports rst_ni]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
