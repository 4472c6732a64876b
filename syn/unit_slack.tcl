# ============================================================================
# unit_slack.tcl : worst setup slack per unit of el_top
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

load_design 1_synth.odb 1_synth.sdc

# top_rst_n reaches its flops without buffers before placement, so only
# data pins are counted. The release is timed in the unit layouts.
set sta_recovery_removal_checks_enabled 0

set report_name $::env(REPORTS_DIR)/el_unit_slack_synth.txt
set report [open $report_name w]

# ----------------------------------------------------------------------------
# Violating endpoints by unit
# ----------------------------------------------------------------------------
# The unit is the first instance name below el_top (u_fcache.u_pipe/... gives
# u_fcache); output ports count under "ports".
foreach corner $::env(CORNERS) {
  set path_ends [find_timing_paths -path_delay max -corner $corner \
                   -group_path_count 1000000 -endpoint_path_count 1 \
                   -slack_max 0.0 -sort_by_slack]
  array unset worst
  array unset count
  array unset total
  array unset from
  array unset to
  foreach path_end $path_ends {
    set end [get_full_name [$path_end pin]]
    if {[regexp {^(u_[A-Za-z0-9_]+)} $end -> unit] == 0} {
      set unit ports
    }
    set slack [sta::time_sta_ui [$path_end slack]]
    if {![info exists worst($unit)]} {
      set worst($unit) $slack
      set from($unit) [get_full_name [[[$path_end path] start_path] pin]]
      set to($unit) $end
      set count($unit) 0
      set total($unit) 0.0
    }
    incr count($unit)
    set total($unit) [expr {$total($unit) + $slack}]
  }
  puts $report "corner $corner, [llength $path_ends] endpoints with negative setup slack"
  foreach unit [lsort [array names worst]] {
    puts $report [format "  %-12s worst %8.1f ps  endpoints %7d  tns %12.1f ps" \
                    $unit $worst($unit) $count($unit) $total($unit)]
    puts $report "    from $from($unit)"
    puts $report "    to   $to($unit)"

  }
}
close $report
puts [exec cat $report_name]
