# ============================================================================
# synth.tcl : gatesyn run for one top at the slow corner
# ============================================================================

# Arguments: top, build list, design list, output folder. Writes the netlist,
# the cell usage, the worst paths and one line with two worst setup slacks in
# picoseconds. The first counts the buffers and wires that layout will add,
# the second is the netlist as written, with ideal wires and no repair.

lassign $argv top build_list design_list out_dir

set platform_lib $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set sdc_file     [file normalize [file dirname [info script]]/../syn/ade_cte.sdc]

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------

# Expands -f/-F lists and +define+ words, the subset the project lists use.
proc read_list {path relative} {
  global rtl_files rtl_defines
  set base [expr {$relative ? [file dirname $path] : [pwd]}]
  set fh   [open $path r]
  set words {}
  foreach line [split [read $fh] "\n"] {
    regsub {//.*$|#.*$} $line {} line
    lappend words {*}$line
  }
  close $fh
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      read_list [file normalize [file join $base [lindex $words $i]]] [expr {$word eq "-F"}]
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { lappend rtl_defines $define }
      }
    } else {
      lappend rtl_files [file normalize [file join $base $word]]
    }
  }
}

set rtl_files   {}
set rtl_defines {}
read_list [file normalize $build_list] 0
read_list [file normalize $design_list] 1

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# The standard cells go first because the first library sets the time unit.
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $platform_lib/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend cell_libs $platform_lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_libs [lsort [glob $platform_lib/fakeregfile_*.lib $platform_lib/fakeram7_*.lib]]

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

set read_options {}
foreach define $rtl_defines {
  lappend read_options -define $define
}
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]

read_rtl -top $top {*}$read_options {*}$rtl_files
link_design $top
read_sdc $sdc_file
synthesize

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/$top.cells
report_checks -path_count 5 > $out_dir/$top.paths
report_estimate -path_count 4 > $out_dir/$top.estimate
report_results > $out_dir/$top.results

set estimate_slack 1e30
set fh [open $out_dir/$top.estimate r]
foreach line [split [read $fh] "\n"] {
  if {[regexp {slack (-?[0-9.]+)$} $line -> slack] && $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
close $fh

set fh [open $out_dir/$top.slack w]
puts $fh [format "%-14s %10.1f %10.1f" $top $estimate_slack [worst_slack -max]]
close $fh
