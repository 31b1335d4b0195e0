# CLOCK AND PORT BUDGETS (ps)
set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
