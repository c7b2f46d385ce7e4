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
read_slang -D SYNTHESIS -D UDC_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  {*}$slang_extra -f $filelist --top $top
hierarchy -check -top $top

# GENERIC SYNTHESIS
# Carry chains map to Kogge-Stone adders, as in the layout flow.
set synth_args [list -noabc -extra-map $flow_home/platforms/common/lcu_kogge_stone.v]

# SYN_UNITS keeps the hierarchy so that every unit's cells can be counted. Each module is then
# mapped on its own, so its timing is not the flat run's.
set keep_units [expr {[info exists ::env(SYN_UNITS)] && $::env(SYN_UNITS) ne ""}]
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
tee -o $out/stat.txt stat {*}$lib_args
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
