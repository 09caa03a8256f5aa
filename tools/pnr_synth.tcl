# Synthesis for layout at the slow corner, with the stages that the equivalence checker reads
lassign $argv out_dir file_list top sdc libs keep_modules threads dont_use reset parameters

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

# Design at the given size
set parameter_args {}
foreach parameter $parameters {
  lappend parameter_args -parameter $parameter
}
read_rtl -top $top -define PST_SYNTHESIS {*}$parameter_args {*}[list_files $file_list]
if {[llength $keep_modules] > 0} {
  set_keep_hierarchy {*}$keep_modules
}
set_reset_inputs $reset

# Registers keep their polarity, so the equivalence checker can pair them with the RTL
set_design_rules -same_polarity
read_sdc $sdc
synthesize -stages $out_dir/stages

report_results > $out_dir/synth_results.rpt
report_cell_usage > $out_dir/synth_cells.rpt
report_checks -path_count 10 -digits 1 > $out_dir/synth_paths.rpt
write_netlist $out_dir/synth.v
