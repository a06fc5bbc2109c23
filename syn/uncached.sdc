# Uncached path constraints, ASAP7 units are picoseconds
#
# Interim port budget: 30% of the period as the maximum delay of every port,
# 0 as the minimum output delay and 100 ps as the minimum input delay. Replace
# it with the delays at the unit's pins in the synthesized block by running
# UNIT=uncached syn/run_pnr.sh --budget after make synth.

current_design flg_uncached

set clock_period 2780
set io_fraction 0.3

# Inputs are launched by flops of other units on the block's clock tree, so the
# earliest input arrives after at least three clock buffers (BUFx16f, about 22 ps
# each) and a flop's clock-to-output time (DFFHQNx1, 33.8 ps) at the fast corner.
# An input delay of 0 made every input-to-flop path a hold violation once this
# unit's own clock tree was built.
set input_min_delay 100

create_clock -name core_clock -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Apply separate minimum and maximum delays on every port, the reset included
set_input_delay -max [expr $clock_period * $io_fraction] -clock core_clock $data_inputs
set_input_delay -min $input_min_delay -clock core_clock $data_inputs
set_output_delay -max [expr $clock_period * $io_fraction] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]
