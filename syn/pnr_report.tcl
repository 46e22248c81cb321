# Spantik-PRF layout sign-off report

# Load the routed design at both corners
source $::env(SUPPRESS)
define_corners WC BC
foreach file $::env(WC_LIBS) {
  read_liberty -corner WC $file
}
foreach file $::env(BC_LIBS) {
  read_liberty -corner BC $file
}
read_db $::env(ODB)
read_sdc $::env(SDC)
read_spef -corner WC $::env(SPEF)
read_spef -corner BC $::env(SPEF)

# Count routing and DRC problems
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  set type [$net getSigType]
  if { $type != "POWER" && $type != "GROUND" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
set drc 0
set failed 0
if { [file exists $::env(DRC)] } {
  set handle [open $::env(DRC)]
  foreach line [split [read $handle] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr drc
    }
  }
  close $handle
} else {
  # A missing router report proves nothing, so it fails the sign-off
  puts "pnr: no router DRC report at $::env(DRC)"
  set failed 1
}
puts "pnr: instances [llength [$block getInsts]], unrouted nets $unrouted, router DRC violations $drc"
if { $unrouted > 0 || $drc > 0 } {
  set failed 1
}

# Find the worst setup slack at the slow corner and hold slack at both
foreach {corner delay name} {WC max setup BC max setup WC min hold BC min hold} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
  if { [llength $paths] == 0 } {
    # A corner that times nothing has not been checked, so it fails
    puts "pnr: $corner $name slack: no constrained path, FAILED"
    set failed 1
    continue
  }
  # take the worst over the path groups, one path each
  set slack [get_property [lindex $paths 0] slack]
  foreach path $paths {
    set slack [expr { min($slack, [get_property $path slack]) }]
  }
  puts [format "pnr: %s %s slack %.1f ps" $corner $name $slack]
  if { $slack < 0 } {
    set failed 1
  }
}
report_checks -path_delay max -scenes WC -digits 1
report_checks -path_delay min -scenes BC -digits 1
puts [expr { $failed ? "pnr: FAIL" : "pnr: PASS" }]
