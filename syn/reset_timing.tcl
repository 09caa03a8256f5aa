# Synchronized reset timed again, once placement has buffered it (see the reset notes in pnr.sdc)
set reset_sync_nets [get_nets -quiet rst_sync_n]
if {[llength $reset_sync_nets] > 0} {
  unset_path_exceptions -through $reset_sync_nets
} else {
  unset_path_exceptions -from [get_ports rst_n]
}
