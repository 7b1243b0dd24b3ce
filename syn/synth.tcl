# Per-module synthesis onto ASAP7

set top $::env(MSL_TOP)
set out $::env(MSL_OUT)
set lib_dir $::env(MSL_LIB_DIR)
set std_libs [lsort [glob $lib_dir/asap7sc7p5t_*.lib]]
set seq_lib [glob $lib_dir/asap7sc7p5t_SEQ_*.lib]
set macro_libs [lsort [glob $lib_dir/fake*.lib]]
set period_ps $::env(MSL_PERIOD_PS)
set mode $::env(MSL_MODE)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the module with its lanes and the macros as black boxes
foreach lib $macro_libs { yosys read_liberty -lib $lib }
set slang_args [list -f $::env(MSL_FLIST) -D MSL_ASAP7_MACROS --top $top]
foreach param $::env(MSL_PARAMS) { lappend slang_args -G $param }
set boxes {}
foreach box $::env(MSL_BOXES) {
  if {$box ne $top} {
    lappend slang_args --blackboxed-module $box
    lappend boxes t:$box
  }
}
foreach extra $::env(MSL_EXTRA) { lappend slang_args $extra }
if {$mode eq "batch"} { lappend slang_args --keep-hierarchy }
yosys read_slang {*}$slang_args
yosys hierarchy -top $top

# List the lane instances with their parameters and tied inputs
yosys select -set lanes {*}$boxes t:fake*
yosys tee -q -o $out.children dump @lanes
if {$mode eq "list"} {
  yosys tee -q -o $out.ports dump $top/x:*
  exit 0
}
yosys select -clear
yosys tee -q -o $out.rtl.stat stat -json

# Propagate tied inputs through each wrapper and count what is left to multiply
if {$mode eq "batch"} {
  foreach wrapper $::env(MSL_BATCH) { yosys setattr -mod -set keep_hierarchy 1 $wrapper\$* }
  yosys proc
  yosys flatten
  yosys opt -full
  yosys wreduce
  yosys opt_clean
  yosys tee -q -o $out.const.stat stat -json
}

# Map to cells, general multipliers as Booth arrays
# Constant products stay plain shifted adds, because Booth recoding of a
# constant operand gave deeper trees than the adds alone
if {$mode eq "batch"} {
  yosys synth -top $top -noabc
} else {
  yosys synth -top $top -flatten -booth -noabc
}
yosys opt_clean
set dont_use_args {}
foreach cell $dont_use { lappend dont_use_args -dont_use $cell }
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args

# Name each flop after the register it holds, so that timing paths are readable
yosys rename -wire -suffix _reg t:*DFF*
set abc_libs {}
foreach lib $std_libs { lappend abc_libs -liberty $lib }

# Give abc a driver and a load so that it buffers high fanout and sizes the cells
set constr [open $out.abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 4.0"
close $constr
yosys abc -D $period_ps -constr $out.abc.constr {*}$abc_libs {*}$dont_use_args
yosys opt_clean
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys splitnets -ports
yosys opt_clean

# Report and write the netlist
set stat_libs {}
foreach lib [concat $std_libs $macro_libs] { lappend stat_libs -liberty $lib }
yosys tee -q -o $out.stat stat -json {*}$stat_libs
yosys write_verilog -noattr -noexpr -nohex -nodec $out.v
yosys tee -q -o $out.boxes.il dump =A:blackbox
