# 600 MHz controller clock; ASAP7 libraries count in picoseconds
set clock_period 1667
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 30 [get_clocks clk]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n enters through the reset synchronizer and releases on a clock edge
set_false_path -from [get_ports rst_n]
