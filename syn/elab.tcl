yosys -import

# abc and friends misbehave under a long TMPDIR
set ::env(TMPDIR) /tmp

proc env_or {name fallback} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $fallback
}

proc select_list {args} {
  return [tee -q -s result.string select -list {*}$args]
}

proc count_cells {pattern} {
  return [llength [select_list {*}$pattern]]
}

# a heading and the first entries of a list, ahead of the error that names its length
proc log_entries {heading entries limit} {
  log $heading
  foreach entry [lrange $entries 0 [expr {$limit - 1}]] {
    log "  $entry"
  }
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
  log_entries "undriven bits (x constants):" $undriven 50
  error "elab: [llength $undriven] undriven connections in $top"
}
if {[llength $x_operands] != 0} {
  log_entries "x constants into logic:" $x_operands 50
  error "elab: [llength $x_operands] x operands in $top"
}

# loops, undriven wires and multiple drivers
# Dead wires are removed first; check is far slower with them and they carry no driver faults.
opt_clean
check -assert

set cells [count_cells {t:*}]
set flops [count_cells {t:$dff t:$adff t:$dffe t:$adffe t:$sdff t:$sdffe t:$aldff t:$dffsr}]
set memory_ports [count_cells {t:$memrd* t:$memwr*}]

# state writes under an asserted reset
# Every flop that reaches a write pin of the state memory or the stash through logic alone
# must have no asynchronous reset, and with the reset wrapper's sample flop tied low every
# write enable must fold to zero. Cones are taken on whole wires, so they can only grow.
proc state_write_check {} {
  set memory_id {\u_ctx_engine.u_store.u_state.g_flop.memory}
  set stash_wire u_ctx_engine.u_store.stash_state
  set gate_owner u_reset_sync
  set stop_types {$dff $dffe $adff $adffe $aldff $aldffe $dffsr $dffsre $sdff $sdffe $sdffce}
  lappend stop_types {$memrd} {$memrd_v2} {$memwr} {$memwr_v2}
  set first_types {t:$dff t:$adff %u t:$aldff %u t:$dffsr %u t:$memrd* %u}
  set async_types {t:$adff t:$aldff %u t:$dffsr %u}

  flatten
  opt_clean
  select -set write_ports t:\$memwr* r:MEMID=$memory_id %i
  select -set write_stash w:$stash_wire %ci1 t:\$dff %i
  set port_count [llength [select_list @write_ports]]
  set stash_count [llength [select_list @write_stash]]
  if {$port_count == 0 || $stash_count == 0} {
    error "elab: state write check found $port_count memory write ports and $stash_count stash flops"
  }

  # first flops behind the write pins
  select -set write_inputs @write_ports @write_stash %u %ci1
  select -set write_cone @write_inputs %ci*:-[join $stop_types ,]
  select -set write_first @write_cone %ci1 {*}$first_types %i
  set first_count [llength [select_list @write_first]]
  set async_flops [select_list @write_first {*}$async_types %i]
  if {[llength $async_flops] != 0} {
    log_entries "flops with an asynchronous reset that reach a state write pin:" $async_flops 200
    error "elab: [llength $async_flops] of $first_count flops behind the state write pins have an asynchronous reset"
  }

  # sampled reset gate
  select -set write_gate w:$gate_owner.* %ci1 t:\$dff %i
  set gate_cells [select_list @write_gate]
  if {[llength $gate_cells] != 1} {
    error "elab: [llength $gate_cells] flops without reset in $gate_owner, one sampled reset expected"
  }
  set gate_wires [select_list @write_gate %co1:+\$dff\[Q\] w:* %i]
  set gate_input [select_list @write_gate %ci1:+\$dff\[D\] w:* %i]
  set gate_wire [lindex [split [lindex $gate_wires 0] /] 1]
  delete @write_gate
  connect -set $gate_wire 1'0
  for {set pass 0} {$pass < 2} {incr pass} {
    opt_expr -mux_undef
    opt_clean
  }
  select -set write_ports t:\$memwr* r:MEMID=$memory_id %i
  select -set write_stash w:$stash_wire %ci1 t:\$dff %i
  set netlist [file join $::env(TMPDIR) "pmap_elab_gate_[pid].il"]
  select @write_ports @write_stash %u
  write_rtlil -selected $netlist
  select -clear
  set handle [open $netlist r]
  set cell_type ""
  set cell ""
  set open_writes {}
  array set pins {}
  while {[gets $handle line] >= 0} {
    set line [string trim $line]
    if {[regexp {^cell (\S+) (\S+)} $line -> type name]} {
      set cell_type $type
      set cell $name
      array unset pins
    } elseif {$line eq "end" && $cell ne ""} {
      if {[string match {$memwr*} $cell_type]} {
        if {![regexp {^[0-9]+'0+$} $pins(EN)]} {
          lappend open_writes "$cell EN $pins(EN)"
        }
      } elseif {$pins(D) ne $pins(Q)} {
        lappend open_writes "$cell D $pins(D)"
      }
      set cell ""
    } elseif {$cell ne "" && [regexp {^connect \\(\S+) (.*)$} $line -> port value]} {
      set pins($port) $value
    }
  }
  close $handle
  file delete $netlist
  if {[llength $open_writes] != 0} {
    log_entries "state writes left open with the sampled reset low:" $open_writes 50
    error "elab: [llength $open_writes] state write pins do not pass the sampled reset [lindex $gate_wires 0]"
  }
  log "state writes: $port_count memory ports and $stash_count stash flops, $first_count first flops without asynchronous reset, shut by [lindex $gate_wires 0] from [join $gate_input]"
  return "write_first_flops=$first_count write_async=0 write_gate=shut"
}

if {$top eq "pmap_top"} {
  set write_result [state_write_check]
} else {
  set write_result "write_check=not_run_below_pmap_top"
  log "state write check not run: $top holds no reset wrapper and context engine together"
}

puts "ELAB PASS top=$top file_list=$file_list cells=$cells flop_cells=$flops memory_ports=$memory_ports latches=0 undriven=0 x_operands=0 check=clean $write_result"
