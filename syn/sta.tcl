# Module timing and lane model at the slow corner

set cell $::env(MSL_CELL)
set out $::env(MSL_OUT)

# Read the netlist with the models and abstracts of its lanes
foreach lef $::env(MSL_LEFS) { read_lef $lef }
foreach lib $::env(MSL_LIBS) { read_liberty $lib }
read_verilog $::env(MSL_NETLIST)
link_design $cell
read_sdc [file join [file dirname [info script]] msl.sdc]

# Buffer the inputs and high fanout by gain as placement would, without wires
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
buffer_ports -inputs -buffer_cell BUFx2_ASAP7_75t_R
repair_design -pre_placement -buffer_gain 4

# Report the worst setup and hold paths
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 1 > $out.paths
report_checks -path_delay min -digits 1 > $out.hold
report_check_types -max_slew -max_capacitance -violators > $out.drv

# Name a flop of the worst path after the register net on its output or input,
# because abc leaves most flop outputs with generated names
proc register_name {pin} {
  if {[$pin is_top_level_port]} { return [get_full_name $pin] }
  if {[catch {get_cells -of_objects $pin} cell] || $cell eq ""} { return [get_full_name $pin] }
  if {![string match *DFF* [get_property $cell ref_name]]} { return [get_full_name $pin] }
  foreach side {output input} {
    foreach cell_pin [get_pins -of_objects $cell -filter "direction == $side"] {
      set net [get_nets -quiet -of_objects $cell_pin]
      if {$net eq "" || [string match {*CLK} [get_full_name $cell_pin]]} continue
      set name [get_full_name $net]
      if {![string match {_*} $name]} {
        return [expr {$side eq "output" ? $name : "$name (D)"}]
      }
    }
  }
  return [get_full_name $pin]
}

set path [lindex [find_timing_paths -path_delay max] 0]
set handle [open $out.slack w]
if {$path eq ""} {
  puts $handle "none"
} else {
  set start [register_name [get_property $path startpoint]]
  set end [register_name [get_property $path endpoint]]
  puts $handle "[format %.1f [get_property $path slack]]\n$start\n$end"
}
close $handle

# Extract the timing model that the parent reads in place of this netlist
write_timing_model -library_name $cell -cell_name $cell $out.lib

# Write an abstract with one pin per port bit, which the parent needs to link the model
set handle [open $out.lef w]
puts $handle "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;"
puts $handle "MACRO $cell\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 1 BY 1 ;"
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  set direction [string toupper [get_property $port direction]]
  puts $handle "  PIN $name\n    DIRECTION $direction ;\n    USE SIGNAL ;"
  puts $handle "    PORT\n      LAYER M4 ;\n        RECT 0 0 0.01 0.01 ;\n    END\n  END $name"
}
puts $handle "END $cell\nEND LIBRARY"
close $handle
exit
