# Spantik-PRF top-level glue netlist

yosys -import

# Read the top with every unit as a black box
set units {spk_decode_queue spk_rat spk_freelist spk_share spk_live spk_ready spk_arb spk_prf
  spk_dispatch spk_iq spk_bypass spk_rob spk_recover spk_perf}
set slang_args [list -f rtl/spk.f --top spk_top --unroll-limit 1000000]
foreach unit $units {
  lappend slang_args --blackboxed-module $unit
}
read_slang {*}$slang_args

# Give each unit instance the module name of its own netlist
# Brackets in a selection are a character class, so match them with "?"
set unit_cells {}
foreach unit $units {
  lappend unit_cells spk_top/t:$unit
}
set count [expr { [llength $::env(GLUE_MAP)] / 2 }]
select -assert-count $count {*}$unit_cells
foreach {instance run} $::env(GLUE_MAP) {
  set pattern "spk_top/[string map {[ ? ] ?} $instance]"
  select -assert-count 1 $pattern
  setattr -set glue_mapped 1 $pattern
  chtype -set $run $pattern

  # Drop the unit parameters, which the netlist has already applied
  set dump $::env(GLUE_OUT).cell
  tee -q -o $dump dump $pattern
  set handle [open $dump]
  foreach {- name} [regexp -all -inline -line {^\s*parameter \\(\S+) } [read $handle]] {
    setparam -unset $name $pattern
  }
  close $handle
}
select -assert-count $count spk_top/a:glue_mapped
# Take each unit's ports from the header of its netlist, and the cells from the library
read_verilog -lib $::env(GLUE_STUBS)
foreach lib $::env(GLUE_LIBS) {
  read_liberty -lib $lib
}
hierarchy -check -top spk_top

# Map the glue logic to the slow-corner cells as the flow does
synth -top spk_top -flatten -noabc
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
dfflibmap -liberty $::env(GLUE_DFF_LIB) {*}$dont_use
opt
setundef -zero
set lib_args {}
foreach lib $::env(GLUE_LIBS) {
  lappend lib_args -liberty $lib
}
set constr $::env(GLUE_OUT).constr
set handle [open $constr w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $constr {*}$lib_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped
tee -o $::env(GLUE_OUT).stat stat {*}$lib_args
write_verilog -noattr -nohex -nodec $::env(GLUE_OUT)
