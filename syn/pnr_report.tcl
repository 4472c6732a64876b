# ============================================================================
# pnr_report.tcl : routed layout figures, checked and tabulated
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# A figure that cannot be read stops the run at once. A figure that misses
# its limit is listed, and the run fails after the table is written.
proc el_fail {message} {
  puts stderr "pnr_report: $message"
  exit 1
}

set misses {}
proc el_miss {message} {
  lappend ::misses $message
}

foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file readable $::env(RESULTS_DIR)/$name]} {
    el_fail "$::env(RESULTS_DIR)/$name is missing"
  }
}

load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set block [ord::get_db_block]
set sta_recovery_removal_checks_enabled 1

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
set corners $::env(CORNERS)
if {[lsort $corners] ne {BC WC}} {
  el_fail "expected the corners WC and BC, found '$corners'"
}

foreach corner $corners {
  foreach delay {max min} {
    set path_ends [find_timing_paths -path_delay $delay -corner $corner \
                     -group_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      el_fail "no $delay path at corner $corner"
    }
    set slack [sta::time_sta_ui [[lindex $path_ends 0] slack]]
    if {![string is double -strict $slack]} {
      el_fail "slack '$slack' of $delay paths at corner $corner"
    }
    set worst($corner,$delay) $slack
    set tns($corner,$delay) [total_negative_slack -corner $corner -$delay]
    if {$slack < 0.0} {
      set check [expr {$delay eq "max" ? "setup" : "hold"}]
      el_miss [format "%s slack %.1f ps at corner %s" $check $slack $corner]
    }
  }
}

# Recovery and removal of the reset flops from rst_n. These paths are part
# of the setup and hold figures above, and a unit without them is not timed
# at its reset port.
foreach corner $corners {
  foreach {delay role} {max recovery min removal} {
    set slack {}
    foreach path_end [find_timing_paths -from [get_ports rst_n] -path_delay $delay \
                        -corner $corner -group_path_count 100 -endpoint_path_count 1 \
                        -sort_by_slack] {
      if {[$path_end check_role] eq $role} {
        set slack [sta::time_sta_ui [$path_end slack]]
        break
      }
    }
    if {![string is double -strict $slack]} {
      el_fail "no $role check from rst_n at corner $corner"
    }
    set worst($corner,$role) $slack
  }
}

# ----------------------------------------------------------------------------
# Router violations
# ----------------------------------------------------------------------------
# The last count of the router's log is the one left after its final
# iteration; the DRC report must agree with it.
set route_log $::env(LOG_DIR)/5_2_route.log
if {![file readable $route_log]} {
  el_fail "$route_log is missing"
}
set log_file [open $route_log r]
set counts [regexp -all -inline -line {Number of violations = ([0-9]+)} [read $log_file]]
close $log_file
if {[llength $counts] == 0} {
  el_fail "no violation count in $route_log"
}
set drc_count [lindex $counts end]

set drc_name $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file readable $drc_name]} {
  el_fail "$drc_name is missing"
}
set drc_file [open $drc_name r]
set drc_listed [regexp -all -line {violation type} [read $drc_file]]
close $drc_file
if {$drc_listed != $drc_count} {
  el_fail "$drc_name lists $drc_listed violations, the router log $drc_count"
}
if {$drc_count > 0} {
  el_miss "router violations: $drc_count"
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {![$net isSpecial] && [$net getITermCount] + [$net getBTermCount] > 1 &&
      [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$unrouted > 0} {
  el_miss "unrouted nets: $unrouted"
}

# ----------------------------------------------------------------------------
# Area and utilization
# ----------------------------------------------------------------------------
# Fill cells are left out, so utilization is the placed logic over the core
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_area 0.0
set macro_area 0.0
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macro_count
  } elseif {[$master getType] ne "CORE_SPACER"} {
    set cell_area [expr {$cell_area + $area}]
    incr cell_count
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
if {$core_area <= 0.0 || $cell_count == 0} {
  el_fail "no core area or no cells in 6_final.odb"
}
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]

# ----------------------------------------------------------------------------
# Run time and memory from the stage logs
# ----------------------------------------------------------------------------
set run_seconds 0
set peak_kb 0
set stage_count 0
foreach log_name [lsort [glob -nocomplain $::env(LOG_DIR)/\[1-6\]_*.log]] {
  set log_file [open $log_name r]
  set text [read $log_file]
  close $log_file
  foreach {line time kb} [regexp -all -inline -line \
                            {Elapsed time: ([0-9:.]+).*Peak memory: ([0-9]+)KB} $text] {
    set seconds 0.0
    foreach field [split $time :] {
      set seconds [expr {$seconds * 60 + [scan $field %f]}]
    }
    set run_seconds [expr {$run_seconds + $seconds}]
    set peak_kb [expr {max($peak_kb, $kb)}]
    incr stage_count
  }
}
if {$stage_count == 0} {
  el_fail "no stage time in $::env(LOG_DIR)"
}

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
set rows {}
foreach corner $corners {
  lappend rows [list "$corner setup slack (ps)" [format %.1f $worst($corner,max)]]
  lappend rows [list "$corner setup TNS (ps)" [format %.1f $tns($corner,max)]]
  lappend rows [list "$corner hold slack (ps)" [format %.1f $worst($corner,min)]]
  lappend rows [list "$corner hold TNS (ps)" [format %.1f $tns($corner,min)]]
  lappend rows [list "$corner recovery slack (ps)" [format %.1f $worst($corner,recovery)]]
  lappend rows [list "$corner removal slack (ps)" [format %.1f $worst($corner,removal)]]
}
lappend rows [list "Router DRC violations" $drc_count]
lappend rows [list "Unrouted nets" $unrouted]
lappend rows [list "Standard cells" $cell_count]
lappend rows [list "Macros" $macro_count]
lappend rows [list "Cell area (um2)" [format %.1f $cell_area]]
lappend rows [list "Macro area (um2)" [format %.1f $macro_area]]
lappend rows [list "Core area (um2)" [format %.1f $core_area]]
lappend rows [list "Die area (um2)" [format %.1f $die_area]]
lappend rows [list "Utilization (%)" [format %.1f $utilization]]
lappend rows [list "Run time (min)" [format %.1f [expr {$run_seconds / 60.0}]]]
lappend rows [list "Peak memory (MB)" [expr {$peak_kb / 1024}]]

lappend rows [list "Result" [expr {[llength $misses] == 0 ? "pass" : "fail"}]]

set table_name $::env(REPORTS_DIR)/el_pnr.txt
set table [open $table_name w]
puts $table "$::env(DESIGN_NAME) after routing"
foreach row $rows {
  puts $table [format "  %-26s %12s" {*}$row]
}
foreach message $misses {
  puts $table "  missed: $message"
}
close $table
puts [exec cat $table_name]

if {[llength $misses] > 0} {
  puts stderr "pnr_report: $::env(DESIGN_NAME) fails sign-off ([join $misses {, }])"
  exit 1
}
exit 0
