# ============================================================================
# reset.tcl : reset recovery and removal timing in layout
# ============================================================================

# Runs before the clock tree, global routing and the final report, each in a
# process of its own.
set sta_recovery_removal_checks_enabled 1

# Take back the reset cut of the constraints. It exists only until the clock
# tree step, whose written constraints no longer hold it, so later steps find
# nothing to take back. The top keeps the cut on its asynchronous rst_n.
set reset_sync_net [get_nets -quiet rst_sync_n]
if {[llength $reset_sync_net] == 0} {
  unset_path_exceptions -from [get_ports rst_n]
} else {
  unset_path_exceptions -through $reset_sync_net
}
