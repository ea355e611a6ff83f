# Unit layout constraints at 368.64 MHz (ASAP7 units are ps)
set clock_period 2713.0
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 10.0 [get_clocks clk]

# I/O budget
# Unit ports face registers of the neighbouring units, which hang on the same clock tree.
# The port delays are therefore taken from the clock arrival at one register of this unit
# (-reference_pin), so that after clock tree synthesis the outside launches and captures
# with our own insertion delay at each corner. A third of the period goes to the outside on
# each side, and the fastest arrival is a flop's own clock-to-output.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set io_max [expr {$clock_period / 3.0}]
set io_min 20.0
set data_inputs [delete_from_list [all_inputs] $clock_port]

set_input_delay -max $io_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $io_min -clock clk -reference_pin $reference -add_delay $data_inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $reference -add_delay [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
