# =============================================================================
# vhq_top.sdc
# Clock and port constraints, ASAP7 time unit (ps)
# =============================================================================

set clock_period 2353
set input_max    [expr {0.30 * $clock_period}]
set input_min    50
set output_max   [expr {0.30 * $clock_period}]
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports only: the reset is asynchronous and unbuffered before placement
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset release is synchronized inside the block
set_false_path -from [get_ports rst_n]
