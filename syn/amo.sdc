# Atomics unit constraints, ASAP7 units are picoseconds
#
# Interim port budget, the same as for the block's own ports: 30% of the period
# as the maximum delay and 0 as the minimum. Replace it with the delays at the
# unit's pins in the synthesized block by running
# UNIT=amo syn/run_pnr.sh --budget after make synth.

current_design flg_amo

set clock_period 2780
set io_fraction 0.3

create_clock -name core_clock -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Apply separate minimum and maximum delays on every port, the reset included
set_input_delay -max [expr $clock_period * $io_fraction] -clock core_clock $data_inputs
set_input_delay -min 0 -clock core_clock $data_inputs
set_output_delay -max [expr $clock_period * $io_fraction] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]
