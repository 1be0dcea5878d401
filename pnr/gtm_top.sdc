# Layout constraints of the traffic manager, in ps

set period 2353
create_clock -name core_clk -period $period [get_ports i_clk]

# Port budgets as in synthesis. The neighbours register both sides of every
# port and take a quarter of the cycle for their clock-to-output or setup and
# the wire.
set port_max [expr {0.25 * $period}]
set port_min 20

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

set_input_delay -clock core_clk -max $port_max $data_inputs
set_input_delay -clock core_clk -min $port_min $data_inputs
set_output_delay -clock core_clk -max $port_max [all_outputs]
set_output_delay -clock core_clk -min $port_min [all_outputs]

# The reset comes from a register of the neighbour too. Its fanout reaches
# every control register, so it gets the same budget and its buffer tree is
# built by repair after placement.
set_input_delay -clock core_clk -max $port_max [get_ports i_rst_n]
set_input_delay -clock core_clk -min $port_min [get_ports i_rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports i_clk]]
set_load 2 [all_outputs]

set_max_fanout 24 [current_design]
set_max_transition 250 [current_design]
