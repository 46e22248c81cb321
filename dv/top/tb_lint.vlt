// Lint waivers of the top-level testbench

`verilator_config

// Class members are reached through handles and the virtual interface, which the usage analysis does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"
lint_off -rule UNDRIVEN -file "*dv/top/*"

// Classes of the testbench package live in include files named by their group, not by one class
lint_off -rule DECLFILENAME -file "*dv/top/spk_tb_*.svh"
