# CLOCK
# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.
set clock_period 3000
create_clock -name core_clk -period $clock_period [get_ports clk_i]

# NEIGHBOUR REGISTERS
# The port delays refer to a virtual clock that stands for the registers of the
# neighbouring units. Those registers sit on the same clock tree as this unit's,
# so the layout must give this clock the tree's arrival at the registers as its
# source latency, at each corner. A port's hold check is then that of a
# register-to-register path across the unit boundary. Against the ideal clock
# edge the tree's insertion delay counted as hold time on every port.
create_clock -name core_io_clk -period $clock_period

# PORTS
# Inputs arrive, and outputs are taken, a fifth of the period away from the
# clock edge at the neighbouring registers. The reset is timed like a data
# input. The minimum delays set the hold checks of the layout.
set io_max_delay 600
set input_min_delay 100
set output_min_delay 50

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_io_clk -max $io_max_delay $data_inputs
set_input_delay -clock core_io_clk -min $input_min_delay $data_inputs
set_output_delay -clock core_io_clk -max $io_max_delay [all_outputs]
set_output_delay -clock core_io_clk -min $output_min_delay [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
