# Spantik-PRF synthesis timing

# Read both corners
# Quiet the known library warnings where this build of OpenSTA can
if { [llength [info commands suppress_message]] > 0 } {
  source $::env(SUPPRESS)
}
define_corners WC BC
foreach file $::env(WC_LIBS) {
  read_liberty -corner WC $file
}
foreach file $::env(BC_LIBS) {
  read_liberty -corner BC $file
}

# Link the netlist and apply the constraints
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC)

# Leave the reset out before placement, because its net is not buffered
# until then and its slack would say nothing about the logic.
set_false_path -from [get_ports rst_n]

# Report the size and the worst paths at each corner
puts "cells: [llength [get_cells *]]"
puts "flops: [llength [all_registers]]"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -max -digits 1
report_checks -path_delay max -scenes WC -digits 1 -fields {fanout}
report_checks -path_delay max -scenes WC -group_path_count 10 -format end
report_checks -path_delay min -scenes BC -digits 1
