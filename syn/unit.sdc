set clock_period 2500
set io_max_delay 500
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
set inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_max_delay -clock clk $inputs
set_input_delay -min $io_min_delay -clock clk $inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# RESET
# The reset net is unbuffered until placement, so its timing is signed off on the layout only.
set reset [get_ports -quiet rst_n]
if {$reset ne ""} {
  set_false_path -from $reset
}
