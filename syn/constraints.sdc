# Spantik-PRF timing constraints

# One clock at 333 MHz (ASAP7 times in picoseconds)
set clock_period 3000
create_clock -name core_clock -period $clock_period [get_ports clk]

# Port groups
# The result buses are driven late by the execution units (exe_spk_*_result_ex
# at the top, exe_byp_*_result into spk_bypass). Every other port of the block
# and of each unit is taken to be launched from or captured by a flop at the
# unit boundary, because the pipeline registers every stage crossing.
set inputs [all_inputs -no_clocks]
set result_buses [get_ports -quiet {exe_*result*}]
set outputs [all_outputs]

# Budget registered inputs and outputs at a fifth of the cycle outside
# (600 ps for clock to output and wire on each side, 1800 ps left inside)
set_input_delay -max 600 -clock core_clock $inputs
set_input_delay -min 50 -clock core_clock $inputs
set_output_delay -max 600 -clock core_clock $outputs
set_output_delay -min 0 -clock core_clock $outputs

# Budget the result buses at 1800 ps, after a 64-bit add outside the block,
# which leaves 1200 ps from the bus to the result and issue registers
if { [llength $result_buses] > 0 } {
  set_input_delay -max 1800 -clock core_clock $result_buses
  set_input_delay -min 50 -clock core_clock $result_buses
}
