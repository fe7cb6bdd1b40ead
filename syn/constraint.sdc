set clk_name clk
set clk_port_name clk
set clk_period 2500

# port budgets in ps
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500

# The negative minimum holds every output until input_delay_min after the clock, the earliest
# change that every unit assumes at its inputs, so the hold budgets of units laid out alone meet.
set output_delay_min [expr { -$input_delay_min }]

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set data_inputs [all_inputs -no_clocks]

# Port delays count from the clock at one register of the unit. The registers of the neighbouring
# units hang on the same balanced tree, so counting from the clock port would turn the whole
# insertion delay into skew and bury the inputs in hold buffers.
set port_reference [lindex [all_registers -clock_pins] 0]

set_input_delay -clock $clk_name -reference_pin $port_reference -max $input_delay_max $data_inputs
set_input_delay -clock $clk_name -reference_pin $port_reference -min $input_delay_min $data_inputs
set_output_delay -clock $clk_name -reference_pin $port_reference -max $output_delay_max [all_outputs]
set_output_delay -clock $clk_name -reference_pin $port_reference -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
