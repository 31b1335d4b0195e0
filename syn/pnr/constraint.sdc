# CLOCK AND PORT BUDGETS (ps)
set clock_period 2500
set clock_uncertainty 50
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays count from a virtual clock that stands for the registers of the neighbouring units.
# The router gives it the arrival of this block's own clock tree, as a neighbour's registers sit
# behind a like tree. Timed from the ideal edge instead, every input would miss hold by the depth
# of the tree.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks {clk clk_ports}]

# Every port but the clock, the reset included, has its own earliest and latest time
set inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk_ports $inputs
set_input_delay -min $input_min -clock clk_ports $inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]
