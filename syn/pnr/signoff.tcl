# Routed-layout signoff figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set report $::env(REPORTS_DIR)/msl_signoff.txt
file delete $report

# Stop when the flow left no extracted parasitics. Slacks on placement estimates
# would not time the routed wires, so the layout must fail rather than pass on them.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "Error: $spef is missing, no signoff figures are written"
  exit 1
}
read_spef $spef
set handle [open $report w]

# Report the worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
  puts $handle "setup $corner [format %.1f [sta::worst_slack -corner $corner -max]]"
  puts $handle "hold $corner [format %.1f [sta::worst_slack -corner $corner -min]]"
}

# Count the signal nets with two or more pins and no wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $handle "routed $routed"
puts $handle "unrouted $unrouted"
close $handle
