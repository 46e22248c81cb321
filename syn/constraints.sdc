# Spantik-PRF timing constraints

# One clock at 333 MHz (ASAP7 times in picoseconds)
set clock_period 3000
create_clock -name core_clock -period $clock_period [get_ports clk]

# Find the port groups
set inputs [all_inputs -no_clocks]
set result_buses [get_ports -quiet {exe_*result*}]
set outputs [all_outputs]

# Give registered boundary inputs and outputs a fifth of the cycle outside
set_input_delay -max 600 -clock core_clock $inputs
set_input_delay -min 50 -clock core_clock $inputs
set_output_delay -max 600 -clock core_clock $outputs
set_output_delay -min 0 -clock core_clock $outputs

# Result buses arrive late, after an execution unit, which leaves the block
# about 1.2 ns from the bus input to the issue register
if { [llength $result_buses] > 0 } {
  set_input_delay -max 1800 -clock core_clock $result_buses
  set_input_delay -min 50 -clock core_clock $result_buses
}
