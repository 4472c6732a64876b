# ============================================================================
# timing.tcl : two-corner timing and size summary
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# ----------------------------------------------------------------------------
# Stage
# ----------------------------------------------------------------------------
if {$::env(EL_STAGE) eq "final"} {
  load_design 6_final.odb 6_final.sdc
  if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -placement
  }
} else {
  load_design 1_synth.odb 1_synth.sdc
}

# Until placement a reset net driven by a cell reaches every flop without
# buffers, as top_rst_n does in el_top, so the figures below time data pins
# only. After placement recovery and removal count like setup and hold.
set sta_recovery_removal_checks_enabled [expr {$::env(EL_STAGE) eq "final"}]

set report_name $::env(REPORTS_DIR)/el_timing_$::env(EL_STAGE).rpt
set summary_name $::env(REPORTS_DIR)/el_summary_$::env(EL_STAGE).txt
file delete $report_name
set summary [open $summary_name w]

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------
set cell_count 0
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  } else {
    incr cell_count
  }
}
puts $summary "design   $::env(DESIGN_NAME)"
puts $summary "stage    $::env(EL_STAGE)"
puts $summary "cells    $cell_count"
puts $summary "macros   $macro_count"

# ----------------------------------------------------------------------------
# Worst paths per corner
# ----------------------------------------------------------------------------
proc path_points {path_end} {
  set start [get_full_name [[[$path_end path] start_path] pin]]
  set end [get_full_name [$path_end pin]]
  return [list $start $end]
}

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set check [expr {$delay eq "max" ? "setup" : "hold"}]
    set path_ends [find_timing_paths -path_delay $delay -corner $corner \
                     -group_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      puts $summary [format "%-3s %-6s none" $corner $check]
      continue
    }
    set worst [lindex $path_ends 0]
    lassign [path_points $worst] start end
    set slack [format "%.1f" [sta::time_sta_ui [$worst slack]]]
    set tns [format "%.1f" [total_negative_slack -corner $corner -$delay]]
    puts $summary [format "%-3s %-6s slack %8s ps  tns %10s ps  from %s  to %s" \
                     $corner $check $slack $tns $start $end]
    set report [open $report_name a]
    puts $report "==== $corner $check"
    close $report
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {fanout cap slew} -digits 1 >> $report_name
  }
}

# ----------------------------------------------------------------------------
# Reset release per corner
# ----------------------------------------------------------------------------
# Recovery and removal from the rst_n port, which has no driver cell, so the
# check is meaningful before placement too. In a unit it covers every reset
# flop, in el_top the synchronizer only.
set sta_recovery_removal_checks_enabled 1
foreach corner $::env(CORNERS) {
  foreach {delay role check} {max recovery recov min removal remov} {
    set path_ends {}
    foreach path_end [find_timing_paths -from [get_ports rst_n] -path_delay $delay \
                        -corner $corner -group_path_count 100 -endpoint_path_count 1 \
                        -sort_by_slack] {
      if {[$path_end check_role] eq $role} {
        lappend path_ends $path_end
      }
    }
    if {[llength $path_ends] == 0} {
      puts $summary [format "%-3s %-6s none" $corner $check]
      continue
    }
    set worst [lindex $path_ends 0]
    lassign [path_points $worst] start end
    set slack [format "%.1f" [sta::time_sta_ui [$worst slack]]]
    puts $summary [format "%-3s %-6s slack %8s ps  from %s  to %s" \
                     $corner $check $slack $start $end]
  }
}

close $summary
puts [exec cat $summary_name]
