yosys -import

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set filelist $::env(SYN_FILELIST)
set slang_extra $::env(SYN_SLANG_ARGS)
set flow_home $::env(SYN_FLOW_HOME)
set period $::env(SYN_PERIOD)
set std_libs $::env(SYN_STD_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set dff_lib $::env(SYN_DFF_LIB)
set vt R

# The platform keeps these out of synthesis, and so do we.
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set lib_args {}
foreach lib [concat $std_libs $macro_libs] {
  lappend lib_args -liberty $lib
}

# READ
# Cells and macros come in as black boxes, so their pins have directions.
read_liberty -overwrite -setattr liberty_cell -lib {*}$std_libs {*}$macro_libs
set slang_base [list -D SYNTHESIS -D UDC_ASAP7_MACROS --keep-hierarchy --compat=vcs \
  --ignore-assertions -f $filelist]

# SYN_UNITS keeps the hierarchy so that every unit's cells can be counted. Each module is then
# mapped on its own, so its timing is not the flat run's.
set keep_units [expr {[info exists ::env(SYN_UNITS)] && $::env(SYN_UNITS) ne ""}]

# The slice core is read once, flattened inside and mapped once for all its instances, while
# the rest is flattened into the top. No optimization crosses the core's boundary, so constants
# and unused outputs at its ports stay in the netlist.
set core udc_slice_core
if {!$keep_units && $top ne $core} {
  read_slang {*}$slang_base {*}$slang_extra --top $top --blackboxed-module $core
  set instances [tee -q -s result.string dump t:$core]
  if {[regexp {cell } $instances]} {
    # Every instance must carry the same parameters, which the core is then read with.
    set core_params {}
    set blocks [lrange [split [regsub -all {\n\s*cell } "\n$instances" "\x01"] "\x01"] 1 end]
    foreach block $blocks {
      set params [regexp -all -inline {parameter \\\S+ \S+} $block]
      if {$block eq [lindex $blocks 0]} {
        set core_params $params
      } elseif {$params ne $core_params} {
        puts "SYNTH FAIL: instances of $core differ in parameters ($core_params, $params)"
        exit 1
      }
    }
    set core_args {}
    foreach param $core_params {
      lassign $param keyword name value
      if {![string is integer -strict $value]} {
        puts "SYNTH FAIL: $core parameter $name has a value that cannot be passed on: $value"
        exit 1
      }
      lappend core_args -G [string trimleft $name \\]=$value
    }
    delete =$core
    # Parameters given for the top are not the core's.
    regsub -all {\s-G\s+\S+} " $slang_extra" {} core_extra
    read_slang {*}$slang_base {*}$core_extra {*}$core_args --top $core
    foreach param $core_params {
      setparam -unset [string trimleft [lindex $param 1] \\] t:$core
    }
    setattr -mod -set keep_hierarchy 1 $core
  }
} else {
  read_slang {*}$slang_base {*}$slang_extra --top $top
}
hierarchy -check -top $top

# GENERIC SYNTHESIS
# Carry chains map to Kogge-Stone adders, as in the layout flow.
set synth_args [list -noabc -extra-map $flow_home/platforms/common/lcu_kogge_stone.v]

set flatten_args [expr {$keep_units ? {} : {-flatten}}]
synth -top $top {*}$flatten_args -run :fine {*}$synth_args

# The layout flow refuses a flop memory over this size.
set memory_max_bits 4096
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set instance [string range $path [expr {$index + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $instance WIDTH] *
    [rtlil::get_param -uint $module $instance SIZE]}]
  if {$bits > $memory_max_bits} {
    puts "SYNTH FAIL: memory $path has $bits bits, over $memory_max_bits as flops"
    exit 1
  }
}

synth -top $top -run fine: {*}$synth_args
chformal -remove
delete t:\$print

# Flops take the names of the registers they hold, for the path reports.
renames -wire
opt -purge

# MAPPING
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_$vt"
puts $constr "set_load 3.898"
close $constr
abc -script $flow_home/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
  -constr $out/abc.constr -D $period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_$vt H -locell TIELOx1_ASAP7_75t_$vt L
insbuf -buf BUFx2_ASAP7_75t_$vt A Y

# OUTPUT
set report [tee -o $out/check.txt -s result.string check -mapped]
if {![regexp {Found and reported 0 problems} $report]} {
  puts "SYNTH FAIL: the mapped netlist has problems, see $out/check.txt"
  exit 1
}
tee -o $out/stat.txt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v

# CELLS PER UNIT
# Every module is flattened on its own copy of the mapped design and counted with its
# submodules.
if {$keep_units} {
  design -save mapped
  set units [open $out/units.txt w]
  foreach module [split [string trim [tee -q -s result.string select -list-mod]] "\n"] {
    design -load mapped
    hierarchy -top $module
    flatten -noscopeinfo
    set report [tee -q -s result.string stat {*}$lib_args]
    if {![regexp {(\d+)\s+\S+\s+cells\n} $report -> cells]} {
      puts "SYNTH FAIL: no cell count for $module"
      exit 1
    }
    set flops 0
    foreach {line count cell} [regexp -all -inline {\n\s*(\d+)\s+\S+\s+(\S*DFF\S*)} $report] {
      incr flops $count
    }
    set area ?
    regexp {Chip area[^:]*:\s*([0-9.]+)} $report -> area
    puts $units "$module $cells $flops $area"
  }
  close $units
  design -load mapped
}
