# The top in OpenSTA, with every lane in place as its timing model

foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

set figures [open $::env(TIMING_OUT) w]
puts $figures "timing of the netlist with pin loads and no wires, the boxes by their models"
puts $figures [format "worst slack %.1f ps" [worst_slack -max]]
puts $figures [format "total negative slack %.1f ps" [total_negative_slack -max]]

# Paths into and out of the boxes
foreach box $::env(TIMING_BOXES) {
  set cells [get_cells -hierarchical -filter "ref_name == $box"]
  if {[llength $cells] == 0} {
    error "no instance of $box in $::env(TIMING_NETLIST)"
  }
  foreach direction {input output} {
    set worst 1e30
    foreach pin [get_pins -of_objects $cells -filter "direction == $direction"] {
      set slack [get_property $pin slack_max]
      if {$slack ne "INF" && $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst == 1e30} {
      error "no timed path at the $direction pins of $box"
    }
    puts $figures [format "worst slack at the %s pins of %s (%d instances) %.1f ps" $direction $box \
      [llength $cells] $worst]
  }
}
close $figures
