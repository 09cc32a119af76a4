# Heath-RTSA unit layout constraints, 80 MHz

set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# Give every port the budget of the block's ports
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 4.0 $inputs
set_input_delay -clock clk -min 0.5 $inputs
set_output_delay -clock clk -max 4.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# Reset arrives from a synchronizer outside the block
set_input_delay -clock clk -max 6.0 [get_ports i_rst_n]
set_input_delay -clock clk -min 0.5 [get_ports i_rst_n]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $inputs

# Until placement is done, only the data paths are timed, for the reason
# given in the block's constraints. The hook before clock tree synthesis
# removes this exception.
set_false_path -from [get_ports i_rst_n] -to [all_registers -data_pins]
