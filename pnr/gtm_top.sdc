# Layout constraints of the traffic manager, in ps

set period 2353
create_clock -name core_clk -period $period [get_ports i_clk]

# The ports are timed against a virtual clock of the same period. The neighbours
# are clocked by a tree like ours, so the router gives this clock the arrival of
# our tree as source latency. Against the ideal clock, every input missed hold
# by the tree's insertion delay (up to 900 ps) and its repair buffered all of
# them.
create_clock -name port_clk -period $period

# Port budgets as in synthesis. The neighbours register both sides of every
# port and take a quarter of the cycle for their clock-to-output or setup and
# the wire.
set port_max [expr {0.25 * $period}]
set port_min 20

# The reset comes from a register of the neighbour too and gets the same
# budget. Synthesis leaves it untimed, because its buffer tree is only built
# by repair after placement.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay -clock port_clk -max $port_max $inputs
set_input_delay -clock port_clk -min $port_min $inputs
set_output_delay -clock port_clk -max $port_max [all_outputs]
set_output_delay -clock port_clk -min $port_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

set_max_fanout 24 [current_design]
set_max_transition 250 [current_design]
