# Unit clock for synthesis, ASAP7 units are picoseconds

# Give the period through a variable, so that the flow passes ABC no delay
# target, as in the block synthesis
set clock_period 2780

create_clock -name core_clock -period $clock_period [get_ports clk]
