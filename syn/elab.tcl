yosys -import

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# yosys-slang drives a variable that nothing assigns from a constant x
# through a $buf cell, so check alone does not see it as undriven.
proc x_driven_signals {rtlil_file} {
  set found {}
  set x_input 0
  set target ""
  set in_buf 0
  set handle [open $rtlil_file r]
  while {[gets $handle line] >= 0} {
    set line [string trim $line]
    if {[string match {cell $buf *} $line]} {
      set in_buf 1
      set x_input 0
      set target ""
    } elseif {$in_buf} {
      if {[regexp {^connect \\A .*'[01xz]*x} $line]} {
        set x_input 1
      } elseif {[regexp {^connect \\Y (.*)$} $line -> signal]} {
        set target $signal
      } elseif {$line eq "end"} {
        if {$x_input} {
          lappend found $target
        }
        set in_buf 0
      }
    }
  }
  close $handle
  return $found
}

proc elab_fail {message} {
  puts "ELAB FAIL: $message"
  exit 1
}

set top [env_or ELAB_TOP udc_top]
set filelist [env_or ELAB_FILELIST rtl/udc_top.f]
set defines [env_or ELAB_DEFINES ""]
set libs [env_or ELAB_LIBS ""]
set out [env_or ELAB_OUT .]
set memory_max_bits [env_or ELAB_MEMORY_MAX_BITS 0]
set label [string trim "$top $defines"]

# READ
# Macro views come in as black boxes, so their pins have directions.
foreach lib $libs {
  read_liberty -lib $lib
}

# The same front-end options as the layout flow, so both see one design.
set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions]
foreach define $defines {
  lappend slang_args -D $define
}
lappend slang_args -f $filelist --top $top

if {[catch {tee -q -o $out/read_slang.log read_slang {*}$slang_args}]} {
  set handle [open $out/read_slang.log r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {: (error|warning): } $line]} {
      puts $line
    }
  }
  close $handle
  elab_fail "$label: read_slang stopped, see $out/read_slang.log"
}
if {[catch {hierarchy -check -top $top}]} {
  elab_fail "$label: missing or unresolved modules"
}

yosys proc
flatten

# CHECKS
set failures {}

set latches [tee -q -s result.string select -list \
  t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*]
if {[string trim $latches] ne ""} {
  puts "Latches:\n$latches"
  lappend failures "latch"
}

# The layout flow drops register initial values without a warning.
set initials [tee -q -s result.string select -list a:init]
if {[string trim $initials] ne ""} {
  puts "Signals with an initial value:\n$initials"
  lappend failures "initial value"
}

write_rtlil $out/elab.il
set undriven [x_driven_signals $out/elab.il]
if {[llength $undriven] > 0} {
  puts "Undriven signals:\n[join $undriven \n]"
  lappend failures "undriven signal"
}

# An incomplete always_comb arrives from read_slang as a mux loop, not a
# latch, so it fails here.
set report [tee -s result.string check]
if {![regexp {Found and reported 0 problems} $report]} {
  lappend failures "combinational loop or latch in always_comb, conflicting drivers or undriven net"
}

# Only a constant reset value turns an asynchronous load into a reset flop.
opt_dff -nodffe -nosdff
set loads [tee -q -s result.string select -list t:\$aldff t:\$aldffe]
if {[string trim $loads] ne ""} {
  puts "Flops reset to a non-constant value:\n$loads"
  lappend failures "asynchronous load"
}

# With the macros mapped, a larger array means a RAM outside the wrappers,
# which the layout flow refuses.
if {$memory_max_bits > 0} {
  memory_collect
  foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
    set index [string first "/" $path]
    set module [string range $path 0 [expr {$index - 1}]]
    set instance [string range $path [expr {$index + 1}] end]
    set bits [expr {[rtlil::get_param -uint $module $instance WIDTH] *
      [rtlil::get_param -uint $module $instance SIZE]}]
    if {$bits > $memory_max_bits} {
      puts "Memory $path has $bits bits"
      lappend failures "flop memory over $memory_max_bits bits"
    }
  }
}

if {[llength $failures] > 0} {
  elab_fail "$label: [join $failures {, }]"
}

tee -q -o $out/stat.log stat
puts "ELAB PASS: $label"
