# ============================================================================
# report.tcl : routed results per corner, after the final report
# ============================================================================

set results_file $::env(REPORTS_DIR)/pnr_results.txt
set block        [ord::get_db_block]
set dbu          [$block getDefUnits]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Taps, fillers and decaps are left out of both figures.
set physical_masters [find_physical_only_masters]
set cell_count  0
set macro_count 0
set cell_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_masters [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macro_count
  } else {
    incr cell_count
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

set die      [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins and no wire counts as unrouted.
set routed_nets   0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  } else {
    incr routed_nets
  }
}

# The router writes one "violation type" line for each marker it leaves.
set drc_violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set drc_handle [open $drc_report r]
  foreach line [split [read $drc_handle] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_violations
    }
  }
  close $drc_handle
}

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

set timing_lines {}
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set wns [sta::worst_slack_scene $scene $min_max]
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    lappend timing_lines [format "%-22s %.1f" ${check}_wns_$corner [sta::time_sta_ui $wns]]
    lappend timing_lines [format "%-22s %.1f" ${check}_tns_$corner [sta::time_sta_ui $tns]]
  }
}

# ----------------------------------------------------------------------------
# Reset recovery and removal per corner
# ----------------------------------------------------------------------------

# The checks end at the asynchronous pins of the registers. A corner without
# such a path writes no figure, so the verdict fails on it.
set sta_recovery_removal_checks_enabled 1
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    set path_ends {}
    if {[llength $async_pins] > 0} {
      set path_ends [find_timing_paths -to $async_pins -path_delay $min_max \
                       -scenes $corner -group_path_count 1 -sort_by_slack]
    }
    if {[llength $path_ends] == 0} {
      puts "report: no $check path at corner $corner"
      continue
    }
    set slack [get_property [lindex $path_ends 0] slack]
    lappend timing_lines [format "%-22s %.1f" ${check}_wns_$corner $slack]
  }
}

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

set results_handle [open $results_file w]
puts $results_handle [format "%-22s %d" cells $cell_count]
puts $results_handle [format "%-22s %d" macros $macro_count]
puts $results_handle [format "%-22s %.1f" cell_area_um2 $cell_area]
puts $results_handle [format "%-22s %.1f" die_area_um2 $die_area]
puts $results_handle [format "%-22s %d" routed_nets $routed_nets]
puts $results_handle [format "%-22s %d" unrouted_nets $unrouted_nets]
puts $results_handle [format "%-22s %d" drc_violations $drc_violations]
foreach line $timing_lines {
  puts $results_handle $line
}
close $results_handle
