# Synthesis at the slow corner, with the reports of make synth
lassign $argv out_dir file_list top sdc libs keep_modules threads dont_use reset params boxes aim

proc list_files {file_list} {
  set files {}
  set handle [open $file_list]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      error "$file_list: options are not taken here: $line"
    }
    lappend files $line
  }
  close $handle
  return $files
}

# Libraries, the first sets the units
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet $dont_use

# Design, with the units kept for their areas
# Sizes of the top, as NAME=VALUE
set rtl_options {}
foreach param $params {
  lappend rtl_options -parameter $param
}
# Modules built in a run of their own, each given as MODULE=SUMMARY. The module's timing model is
# among the libraries, and its cells and area come from the summary of its run.
set box_summaries {}
foreach box $boxes {
  lassign [split $box =] module box_summary
  lappend rtl_options -blackbox $module
  dict set box_summaries $module $box_summary
}
read_rtl -top $top -define PST_SYNTHESIS {*}$rtl_options {*}[list_files $file_list]
set_keep_hierarchy {*}$keep_modules
set_reset_inputs $reset

# A memory over the limit is cut to one word, so the run still reports it and then fails
set_memory_limit -mock 4096
read_sdc $sdc

# A share of the period to build for, below 1 where a netlist must keep a margin for its timing
# with ideal clocks and fan-out wires
if {$aim ne ""} {
  set_layout_estimate -figures [list aim $aim]
}
synthesize

report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 10 -digits 1 > $out_dir/paths.rpt
report_checks -path_count 20 -format end -digits 1 > $out_dir/endpoints.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
write_netlist $out_dir/$top.v

proc read_lines {file} {
  set handle [open $file]
  set lines [split [string trimright [read $handle]] "\n"]
  close $handle
  return [lsearch -all -inline -not -regexp $lines {^#}]
}

# Worst path from each input port and to each output port, the bits of a bus taken together
proc port_names {ports} {
  set names {}
  foreach port $ports {
    regsub {\[\d+\]$} [get_full_name $port] {} name
    if {$name ni $names} {
      lappend names $name
    }
  }
  return [lsort $names]
}

proc port_slack {report} {
  foreach line [read_lines $report] {
    if {[regexp {^Endpoint \S+, slack (\S+), from \S+} $line -> slack]} {
      return [format "%9s ps" $slack]
    }
  }
  return [format "%12s" "no path"]
}

file mkdir $out_dir/ports
set input_ports [port_names [all_inputs -no_clocks]]
set output_ports [port_names [all_outputs]]
foreach name $input_ports {
  report_checks -from [get_ports $name*] -format end -digits 1 > $out_dir/ports/from_$name.rpt
}
foreach name $output_ports {
  report_checks -to [get_ports $name*] -format end -digits 1 > $out_dir/ports/to_$name.rpt
}

# Slack by the estimate of the layout, from the notes FLOW-040 and FLOW-046 of this run
# Make sends the run's messages to synth.log beside the reports, and no command returns these
# figures, so they are read back from there. A note that is missing or not understood stops the run.
proc layout_estimate {log} {
  set handle [open $log]
  set text [read $handle]
  close $handle
  if {![regexp -line {\[FLOW-040\] (.*)$} $text -> note]} {
    error "$log: no FLOW-040 note, so there is no estimate of the layout"
  }
  if {[regexp {is missed by (\d+) ps} $note -> miss]} {
    set slack [expr {-$miss}]
  } elseif {[regexp {is met with (\d+) ps to spare} $note -> spare]} {
    set slack $spare
  } else {
    error "$log: FLOW-040 not understood: $note"
  }
  set path ""
  regexp -line {\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]? } $text -> from to
  if {[info exists from]} {
    set path "$from -> $to"
  }
  return [list $slack $path]
}

# Summary
lassign [layout_estimate $out_dir/synth.log] estimate_slack estimate_path
set summary [open $out_dir/summary.txt w]
puts $summary "timing with an ideal clock and wires estimated by fan-out"
puts $summary [format "worst negative slack %.1f ps" [expr {min([worst_slack -max], 0.0)}]]
puts $summary [format "total negative slack %.1f ps" [total_negative_slack -max]]
puts $summary ""
puts $summary "timing by the estimate of the layout (wires, clock tree, port buffers), see estimate.rpt"
puts $summary [format "worst slack %d ps" $estimate_slack]
if {$estimate_path ne ""} {
  puts $summary "latest path $estimate_path"
}

# Cells and area per unit, over all its instances
# A module that is built once serves every instance, so the report lists it once. Variants of one
# module, by parameters (__hash) or by constants (\$n), count as that module.
set instances {}
set netlist [open $out_dir/$top.v]
while {[gets $netlist line] >= 0} {
  if {[string match "  pst_*" $line] && [regexp {^\s+(pst_\S+)\s+\S} $line -> module]} {
    dict incr instances $module
  }
}
close $netlist

# A black box is a cell of its model in the netlist: its count and model area are taken out of the
# module that holds it, and its own run's cells and area are put in their place.
proc box_total {summary_file} {
  foreach line [read_lines $summary_file] {
    if {[regexp {^total\s+(\d+)\s+([0-9.]+)$} $line -> cells area]} {
      return [list $cells $area]
    }
  }
  error "$summary_file: no total line"
}

set boxes_found {}
set units {}
set module ""
foreach line [read_lines $out_dir/cells.rpt] {
  if {[regexp {^=== design hierarchy ===} $line]} {
    set module ""
  } elseif {[regexp {^=== (\S+) ===} $line -> module]} {
  } elseif {$module ne "" && [regexp {^\s+(\d+)\s+([0-9.]+)\s+(\S+)$} $line -> count area cell] &&
            [dict exists $box_summaries $cell]} {
    dict set boxes_found $cell [list $module $count $area]
  } elseif {[regexp {^\s+(\d+)\s+([0-9.]+) cells$} $line -> cells area]} {
    if {$module eq ""} {
      set total [list $cells $area]
      continue
    }
    set count [expr {$module eq $top ? 1 : ([dict exists $instances $module] ? [dict get $instances $module] : 0)}]
    regsub {\$\d+$} $module {} unit
    regsub {__[0-9a-f]+$} $unit {} unit
    if {![dict exists $units $unit]} {
      dict set units $unit {0 0 0.0}
    }
    lassign [dict get $units $unit] unit_count unit_cells unit_area
    dict set units $unit [list [expr {$unit_count + $count}] [expr {$unit_cells + $count * $cells}] \
      [expr {$unit_area + $count * $area}]]
  }
}

set rest $total
set whole $total
dict for {box box_summary} $box_summaries {
  if {![dict exists $boxes_found $box]} {
    error "$out_dir/cells.rpt: the black box $box is not in the netlist"
  }
  lassign [dict get $boxes_found $box] holder count model_area
  if {$holder ne $top} {
    error "$out_dir/cells.rpt: the black box $box lies in $holder, not in $top"
  }
  lassign [dict get $units $top] top_count top_cells top_area
  dict set units $top [list $top_count [expr {$top_cells - $count}] [expr {$top_area - $model_area}]]
  lassign [box_total $box_summary] box_cells box_area
  dict set units "$box (box)" [list $count [expr {$count * $box_cells}] [expr {$count * $box_area}]]
  lassign $rest rest_cells rest_area
  set rest [list [expr {$rest_cells - $count}] [expr {$rest_area - $model_area}]]
  lassign $whole whole_cells whole_area
  set whole [list [expr {$whole_cells - $count + $count * $box_cells}] \
    [expr {$whole_area - $model_area + $count * $box_area}]]
}

puts $summary ""
puts $summary [format "%-28s %9s %9s %12s" unit instances cells "area (um2)"]
dict for {unit figures} $units {
  puts $summary [format "%-28s %9d %9d %12.1f" $unit {*}$figures]
}
if {[dict size $box_summaries] > 0} {
  puts $summary [format "%-28s %9s %9d %12.1f" "total without the boxes" "" {*}$rest]
}
puts $summary [format "%-28s %9s %9d %12.1f" total "" {*}$whole]

puts $summary ""
puts $summary "twenty worst endpoints, each with its worst path"
foreach line [read_lines $out_dir/endpoints.rpt] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    puts $summary [format "%9s ps  %s -> %s" $slack $start $end]
  }
}

puts $summary ""
puts $summary "worst slack from each input port"
foreach name $input_ports {
  puts $summary [format "%s  %s" [port_slack $out_dir/ports/from_$name.rpt] $name]
}
puts $summary ""
puts $summary "worst slack to each output port"
foreach name $output_ports {
  puts $summary [format "%s  %s" [port_slack $out_dir/ports/to_$name.rpt] $name]
}

# Addressed storage over 4,096 bits belongs behind the RAM wrapper
set large {}
foreach line [read_lines $out_dir/memories.rpt] {
  if {[regexp {= (\d+) bits} $line -> bits] && $bits > 4096} {
    lappend large $line
  }
}
puts $summary ""
puts $summary "inferred memories over 4,096 bits: [llength $large]"
foreach line $large {
  puts $summary "  $line"
}
close $summary

if {[llength $large] > 0} {
  error "inferred memories over 4,096 bits, see $out_dir/memories.rpt"
}
