# Before clock tree synthesis: port delays counted from the clock at one of our flops, then the reset
# timed again (see the port and reset notes in bf_pnr.sdc)
set syn_dir [file dirname [file normalize [info script]]]

# Any flop serves, since the tree balances its sinks. The RAM macros' clock pins are left out.
set flop_clocks [get_pins -quiet -hierarchical */CLK]
if {[llength $flop_clocks] == 0} {
  error "no flop clock pin to count the port delays from"
}
set port_reference [lindex $flop_clocks 0]
source [file join $syn_dir bf_pnr.sdc]
unset port_reference

source [file join $syn_dir reset_timing.tcl]
