# Module timing constraints, slow corner

set period 2083
set data_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk" && ![string match "*rst_n*" $name]} { lappend data_inputs $port }
}

# Clock the module, or a virtual clock if it has none
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $period [get_ports clk]
} else {
  create_clock -name clk -period $period
}

# Registered neighbours on both sides
set_input_delay -clock clk -max 80 $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max 60 [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Resets are not buffered before placement, so only data pins are timed
set reset_ports [get_ports -quiet *rst_n*]
if {[llength $reset_ports] > 0} { set_false_path -from $reset_ports }
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} { set_false_path -to $async_pins }
