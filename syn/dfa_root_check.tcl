# ============================================================================
# dfa_root_check.tcl : one root write register per el_dfa engine
# ============================================================================

# Each engine writes its root store from flops of its own. A flat run merges
# equal registers across engines, and then one flop drives the write enables
# of every engine's root macros again. The check walks back from the write
# enable of every root macro to the flops that drive it, and fails unless
# every engine is found and is driven by its own flops only.

if {![file readable $::env(RESULTS_DIR)/1_synth.odb]} {
  puts stderr "dfa_root_check: $::env(RESULTS_DIR)/1_synth.odb is missing"
  exit 1
}
read_db $::env(RESULTS_DIR)/1_synth.odb
set block [ord::get_db_block]
set engines_expected $::env(EL_DFA_ENGINES)

proc el_engine_of {name} {
  if {[regexp {g_engine\\?\[([0-9]+)\\?\]} $name -> engine]} {
    return $engine
  }
  return ""
}

proc el_is_flop {inst} {
  return [regexp {^(DFF|SDF|DHL|DLL|ASYNC_DFF)} [[$inst getMaster] getName]]
}

# Flops in the input cone of one pin, through combinational cells only
proc el_cone_flops {iterm depth} {
  global el_seen
  set flops {}
  set net [$iterm getNet]
  if {$net eq "NULL" || $depth > 12} {
    return $flops
  }
  foreach driver [$net getITerms] {
    if {[$driver getIoType] ne "OUTPUT"} {
      continue
    }
    set inst [$driver getInst]
    set name [$inst getName]
    if {[info exists el_seen($name)]} {
      continue
    }
    set el_seen($name) 1
    if {[el_is_flop $inst]} {
      lappend flops $name
    } elseif {![[$inst getMaster] isBlock]} {
      foreach input [$inst getITerms] {
        if {[$input getIoType] eq "INPUT" &&
            [[$input getMTerm] getSigType] eq "SIGNAL"} {
          lappend flops {*}[el_cone_flops $input [expr {$depth + 1}]]
        }
      }
    }
  }
  return $flops
}

# ----------------------------------------------------------------------------
# Root macros and their drivers
# ----------------------------------------------------------------------------
array set macros {}
array set foreign {}
array set own {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {![[$inst getMaster] isBlock] || ![string match *u_root* $name]} {
    continue
  }
  set engine [el_engine_of $name]
  if {$engine eq ""} {
    continue
  }
  set enable [$inst findITerm wen_in]
  if {$enable eq "NULL"} {
    puts stderr "dfa_root_check: $name has no wen_in pin"
    exit 1
  }
  incr macros($engine)
  array unset el_seen
  foreach flop [el_cone_flops $enable 0] {
    if {[el_engine_of $flop] eq $engine} {
      set own($engine,$flop) 1
    } else {
      set foreign($engine,$flop) 1
    }
  }
}

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
set failed 0
set engines [lsort -integer [array names macros]]
if {[llength $engines] != $engines_expected} {
  puts stderr "dfa_root_check: found root macros of [llength $engines] engines, expected $engines_expected"
  set failed 1
}
foreach engine $engines {
  set own_count [llength [array names own $engine,*]]
  set foreign_count [llength [array names foreign $engine,*]]
  puts [format "engine %2d  root macros %d  own flops %d  other flops %d" \
          $engine $macros($engine) $own_count $foreign_count]
  if {$own_count == 0 || $foreign_count != 0} {
    foreach key [array names foreign $engine,*] {
      puts stderr "dfa_root_check: engine $engine root write driven by [lindex [split $key ,] 1]"
    }
    set failed 1
  }
}
if {$failed} {
  puts stderr "dfa_root_check: root write copies merged or missing"
  exit 1
}
puts "dfa_root_check: $engines_expected engines, each root store written from its own flops"
exit 0
