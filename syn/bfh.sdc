# CLOCK
# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.
set clock_period 3000
create_clock -name core_clk -period $clock_period [get_ports clk_i]

# PORTS
# Inputs arrive, and outputs are taken, a fifth of the period away from the
# clock edge, as from a register of the neighbouring logic. The reset is timed
# like a data input. The minimum delays set the hold checks of the layout.
set io_max_delay 600
set input_min_delay 100
set output_min_delay 50

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max $io_max_delay $data_inputs
set_input_delay -clock core_clk -min $input_min_delay $data_inputs
set_output_delay -clock core_clk -max $io_max_delay [all_outputs]
set_output_delay -clock core_clk -min $output_min_delay [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
