# Core clock at 360 MHz, ASAP7 units are picoseconds

current_design flg_lsu

set clock_period 2780
set io_fraction 0.3

create_clock -name core_clock -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst}]]

# Apply separate minimum and maximum delays on every port
set_input_delay -max [expr $clock_period * $io_fraction] -clock core_clock $data_inputs
set_input_delay -min 0 -clock core_clock $data_inputs
set_output_delay -max [expr $clock_period * $io_fraction] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# Time data pins only before placement, because the reset is not buffered yet
set_false_path -from [get_ports rst]
