# Module timing at the slow corner

# Read the netlist, with the abstracts when OpenROAD runs it
if {[info commands read_lef] ne ""} {
  foreach lef $::env(MSL_LEFS) { read_lef $lef }
}
foreach lib $::env(MSL_STA_LIBS) { read_liberty $lib }
read_verilog $::env(MSL_NETLIST)
link_design $::env(MSL_TOP)
read_sdc [file join [file dirname [info script]] msl.sdc]

# Buffer the inputs and high fanout by gain as placement would, without wires
if {[info commands repair_design] ne ""} {
  set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
  buffer_ports -inputs -buffer_cell BUFx2_ASAP7_75t_R
  repair_design -pre_placement -buffer_gain 4
}

# Report the worst setup and hold paths
set report $::env(MSL_REPORT)
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 1 > $report.paths
report_checks -path_delay min -digits 1 > $report.hold
report_worst_slack -max -digits 1 > $report.slack
report_tns -digits 1 >> $report.slack
report_check_types -max_slew -max_capacitance -violators > $report.drv

# Report the worst path into each lane of a batch
if {[info exists ::env(MSL_INSTANCES)]} {
  set handle [open $report.instances w]
  foreach inst $::env(MSL_INSTANCES) {
    set path [lindex [find_timing_paths -path_delay max -to [get_pins $inst/*/D]] 0]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $handle "$inst [get_property $path slack] $start $end"
  }
  close $handle
}
exit
