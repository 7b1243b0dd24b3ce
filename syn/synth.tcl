# Module synthesis onto ASAP7

set top $::env(MSL_TOP)
set out $::env(MSL_OUT)
set lib_dir $::env(MSL_LIB_DIR)
set std_libs [lsort [glob $lib_dir/asap7sc7p5t_*.lib]]
set seq_lib [glob $lib_dir/asap7sc7p5t_SEQ_*.lib]
set macro_libs [lsort [glob $lib_dir/fake*.lib]]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set variants [expr {[info exists ::env(MSL_VARIANTS)] ? $::env(MSL_VARIANTS) : $top}]

# Inputs that a parent ties to a constant, which the lane is synthesized with
set tied_ports {msl_fft_bfly {tw_re tw_im}}

# Read the module with its lanes and the macros as black boxes
foreach lib $macro_libs { yosys read_liberty -lib $lib }
set slang_args [list -f $::env(MSL_FLIST) -D MSL_ASAP7_MACROS --top $top]
foreach param $::env(MSL_PARAMS) { lappend slang_args -G $param }
foreach box $::env(MSL_BOXES) {
  if {$box ne $top} { lappend slang_args --blackboxed-module $box }
}
yosys read_slang {*}$slang_args
yosys hierarchy -top $top

# Name every lane instance after its type, parameters and tied inputs, so
# that each unique lane is synthesized once and its timing model found by name
proc verilog_const {value} {
  if {[regexp {^(\d+)'([01xz]+)$} $value -> width bits]} { return "$width'b$bits" }
  return $value
}

proc read_lanes {path tied_ports} {
  set lanes {}
  set cell ""
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set words [regexp -all -inline {\S+} $line]
    switch -- [lindex $words 0] {
      cell {
        set type [string trimleft [lindex $words 1] \\]
        set cell [string trimleft [lindex $words 2] \\]
        set params {}
        set ties {}
      }
      parameter {
        if {$cell ne ""} {
          lappend params "[string trimleft [lindex $words end-1] \\]=[verilog_const [lindex $words end]]"
        }
      }
      connect {
        set port [string trimleft [lindex $words 1] \\]
        if {$cell ne "" && [dict exists $tied_ports $type]
            && $port in [dict get $tied_ports $type]
            && [regexp {^\d+'[01]+$} [lindex $words 2]]} {
          lappend ties "$port=[verilog_const [lindex $words 2]]"
        }
      }
      end {
        if {$cell ne ""} {
          if {[dict exists $tied_ports $type]
              && [llength $ties] != [llength [dict get $tied_ports $type]]} {
            set ties {}
          }
          set key "$type [join $params ,] [join [lsort $ties] ,]"
          set name "${type}_[format %08x [zlib crc32 $key]]"
          lappend lanes [list $cell $name $type $params $ties]
        }
        set cell ""
      }
    }
  }
  close $handle
  return $lanes
}

yosys tee -q -o $out.lanes.il dump t:msl_*
set lanes [read_lanes $out.lanes.il $tied_ports]
proc field {items} { expr {$items eq {} ? "-" : [join $items ,]} }

# List the lanes for the driver, one instance a line
set handle [open $out.lanes w]
foreach lane $lanes {
  lassign $lane cell name type params ties
  puts $handle "$name $type [field $params] [field $ties]"
}
close $handle

# Copy the module once per variant and tie the inputs of each copy
set names {}
set booth -booth
foreach variant [split $variants ";"] {
  set name [lindex $variant 0]
  lappend names $name
  if {$name eq $top} continue
  yosys copy $top $name
  foreach tie [lrange $variant 1 end] {
    lassign [split $tie =] port value
    yosys delete -input $name/w:$port
    yosys cd $name
    yosys connect -set $port $value
    yosys cd ..
    set booth ""
  }
}
if {$top ni $names} { yosys delete $top }

# Clear the top mark that every copy inherits, and start synth past its
# hierarchy step, which would keep only one variant
yosys setattr -mod -unset top
yosys hierarchy -check

# Map to cells, general multipliers as Booth arrays
# Constant products stay plain shifted adds, because Booth recoding of a
# constant operand gave deeper trees than the adds alone
yosys synth -flatten {*}$booth -noabc -run coarse:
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
yosys abc -D $::env(MSL_PERIOD_PS) -constr $out.abc.constr {*}$abc_libs {*}$dont_use_args
yosys opt_clean
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys opt_clean

# Give each lane instance its unique name and drop its parameters, which the
# timer would not accept on a cell
set escape {[ \\[ ] \\] * \\* ? \\?}
set param_names {}
foreach lane $lanes {
  foreach param [lindex $lane 3] { dict set param_names [lindex [split $param =] 0] 1 }
}
foreach module $names {
  foreach param [dict keys $param_names] { yosys setparam -unset $param $module/t:msl_* }
  foreach lane $lanes {
    lassign $lane cell name
    yosys chtype -set $name "$module/[string map $escape $cell]"
  }
}

# Report and write the netlist
set stat_libs {}
foreach lib $std_libs { lappend stat_libs -liberty $lib }
yosys tee -q -o $out.stat stat -json {*}$stat_libs
yosys write_verilog -noattr -noexpr -nohex -nodec $out.v
