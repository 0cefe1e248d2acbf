set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# port budgets, 20% of the period for the logic outside the block
set io_max [expr {$clock_period * 0.20}]
set io_min [expr {$clock_period * 0.05}]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]

# a negative minimum output delay stands for a hold time of io_min at the receiver
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
