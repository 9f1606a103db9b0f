yosys -import

# abc and friends misbehave under a long TMPDIR
set ::env(TMPDIR) /tmp

proc env_or {name fallback} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $fallback
}

proc count_cells {pattern} {
  return [llength [tee -q -s result.string select -list {*}$pattern]]
}

set file_list [env_or ELAB_F rtl/pmap_full.f]
set top [env_or ELAB_TOP pmap_top]

# liberty cells such as the register-file macros are read as black boxes
foreach liberty [env_or ELAB_LIBS ""] {
  read_liberty -lib $liberty
}

# Processes are left to yosys proc so that an incomplete assignment shows up
# as a latch cell rather than being folded by the frontend.
set slang_args [list --no-proc --ignore-assertions --ignore-timing -f $file_list --top $top]
foreach define [env_or ELAB_DEFINES ""] {
  lappend slang_args -D $define
}
foreach parameter [env_or ELAB_PARAMS ""] {
  lappend slang_args -G $parameter
}
lappend slang_args {*}[env_or ELAB_SLANG_ARGS ""]
read_slang {*}$slang_args

hierarchy -check -top $top
yosys proc

# latches
set latch_pattern {t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH* t:$_SR_*}
set latches [count_cells $latch_pattern]
if {$latches != 0} {
  log "latch cells:"
  foreach cell [tee -q -s result.string select -list {*}$latch_pattern] {
    log "  $cell"
  }
  error "elab: $latches latch cells in $top"
}

# undriven bits and x operands
# The frontend ties an undriven variable to a constant x through a buffer,
# which check cannot see, so a buffer or a direct connection from an x
# constant counts as undriven. Multiplexer and memory x inputs from
# out-of-range selects are left alone, because the branch is never taken. An
# x constant into any other cell is an out-of-range read that feeds logic,
# which two-state simulation reads as zero and synthesis may resolve to any
# value, so it fails too.
set netlist [file join $::env(TMPDIR) "pmap_elab_[pid].il"]
write_rtlil $netlist
set handle [open $netlist r]
set module ""
set cell ""
set cell_type ""
set source ""
set undriven {}
set x_operands {}
while {[gets $handle line] >= 0} {
  set line [string trim $line]
  if {[regexp {^attribute \\src "([^"]*)"} $line -> text]} {
    set source $text
  } elseif {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^cell (\S+) (\S+)} $line -> type name]} {
    set cell_type $type
    set cell $name
  } elseif {$line eq "end"} {
    set cell ""
    set cell_type ""
  } elseif {[regexp {^connect (\S+) (.*)$} $line -> port value]} {
    if {![regexp {[0-9]+'[01xz]*[xz]} $value]} {
      continue
    }
    if {$cell ne "" && $cell_type in {$mux $pmux $bmux $memrd_v2}} {
      continue
    }
    if {$cell ne "" && $cell_type ne {$buf} && $cell_type ne {$pos}} {
      lappend x_operands "$module $cell_type $cell $port ($source)"
      continue
    }
    lappend undriven "$module $cell $port ($source)"
  }
}
close $handle
file delete $netlist
if {[llength $undriven] != 0} {
  log "undriven bits (x constants):"
  foreach entry [lrange $undriven 0 49] {
    log "  $entry"
  }
  error "elab: [llength $undriven] undriven connections in $top"
}
if {[llength $x_operands] != 0} {
  log "x constants into logic:"
  foreach entry [lrange $x_operands 0 49] {
    log "  $entry"
  }
  error "elab: [llength $x_operands] x operands in $top"
}

# loops, undriven wires and multiple drivers
# Dead wires are removed first; check is far slower with them and they carry no driver faults.
opt_clean
check -assert

set cells [count_cells {t:*}]
set flops [count_cells {t:$dff t:$adff t:$dffe t:$adffe t:$sdff t:$sdffe t:$aldff t:$dffsr}]
set memory_ports [count_cells {t:$memrd* t:$memwr*}]
puts "ELAB PASS top=$top file_list=$file_list cells=$cells flop_cells=$flops memory_ports=$memory_ports latches=0 undriven=0 x_operands=0 check=clean"
