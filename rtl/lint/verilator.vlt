// Lint waivers for Verilator

`verilator_config

// Every waiver names one rule and the narrowest file or message that it can,
// with its reason on the line above it.

// Allow the checkers to read the reset in disable iff. The design itself
// uses rst_n only as an asynchronous reset, and a synchronous use in rtl/
// still warns because the match names the checker folder.
lint_off -rule SYNCASYNCNET -file "*" -match "*check/spk_*_chk.sv:*Location of sync usage*"

// Keep the interrupt flag of trap_t under its interface name. It only clashes
// with a C++ keyword, which Verilator renames in its generated code.
lint_off -rule SYMRSVDWORD -file "*rtl/spk_pkg.sv" -match "*'interrupt'*"

// Let the package helpers take whole integers, the full configuration and
// full register tags. rob_add, preg_bank, preg_row and class_latency each
// read only the bits they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/spk_pkg.sv" -match "*function variable are not used: 'n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/spk_pkg.sv" -match "*function variable are not used: 'entries'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/spk_pkg.sv" -match "*function variable are not used: 'preg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/spk_pkg.sv" -match "*function variable are not used: 'cfg'*"

// Keep the named write-port width and the reduced formal configuration in
// the package. CFG_FORMAL is used only by the formal harnesses.
lint_off -rule UNUSEDPARAM -file "*rtl/spk_pkg.sv" -match "*'BANK_WRITE_PORTS'*"
lint_off -rule UNUSEDPARAM -file "*rtl/spk_pkg.sv" -match "*'CFG_FORMAL'*"

// Leave the tag broadcasts of the load and store ports open, because loads
// wake their dependents by capture and stores write no register. Only I0
// issues serializing micro-ops.
lint_off -rule UNUSEDSIGNAL -file "*rtl/spk_top.sv" -match "*'iq_wake_is'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/spk_top.sv" -match "*'iq_serial_issued_is'*"

// Let Verilator order the wake broadcast as a whole vector. Its paths through
// capture and select are acyclic bit by bit (make elab finds no
// combinational loop), and the whole-vector view costs simulation speed only.
lint_off -rule UNOPTFLAT -file "*" -match "*Circular combinational logic: '*iq_all_wake_is'*"


// Pass the bank's count of new results to the room count, where only the
// bound checker reads it to match arrivals against the room's commitments.
lint_off -rule UNUSEDSIGNAL -file "*rtl/spk_prf_room.sv" -match "*'bank_room_written_wb'*"
