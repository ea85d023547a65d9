# Synthesis of one top at the slow corner, with timing and area reports

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

# File list, with nested lists and include folders
proc read_file_list {path} {
  set fh [open $path r]
  set words [regsub -all -line {//.*$} [read $fh] ""]
  close $fh
  set files {}
  set includes {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lassign [read_file_list [lindex $words $index]] nested_files nested_includes
      lappend files {*}$nested_files
      lappend includes {*}$nested_includes
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } else {
      lappend files $word
    }
  }
  return [list $files $includes]
}

set top [setting SYNTH_TOP]
set out_dir [setting SYNTH_OUT]
file mkdir $out_dir

# Cell libraries first, since the first sets the time unit
read_liberty -dont_use [setting SYNTH_DONT_USE] {*}[setting SYNTH_LIBS]
read_lef {*}[setting SYNTH_LEFS]
set_thread_count [setting SYNTH_THREADS]

# Trees to macro and register pins are buffered here, so that the reports show them. Synthesis
# aims at 90% of the period to leave room for what layout loses; the reports still time against
# the full clock of the constraints.
set_layout_estimate -figures {pin_trees 4 aim 0.9}

lassign [read_file_list [setting SYNTH_FILES]] files includes
set options [list -top $top]
foreach folder $includes {
  lappend options -include $folder
}
foreach define [setting SYNTH_DEFINES] {
  lappend options -define $define
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend options -parameter $parameter
  }
}
# For a netlist that goes on to layout and a proof, registers keep the polarity of the source and
# the inner stages are written to guide eqcheck.
set stage_options {}
if {[info exists ::env(SYNTH_PROOF)] && $::env(SYNTH_PROOF) eq "1"} {
  set_design_rules -same_polarity
  set stage_options [list -stages $out_dir/stages]
}

# Modules kept whole, so that the cell report counts each of them
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy {*}$::env(SYNTH_KEEP)
}

read_rtl {*}$options {*}$files

read_sdc [setting SYNTH_SDC]
synthesize -effort [setting SYNTH_EFFORT] {*}$stage_options

# Reports
set report $out_dir/$top.timing.rpt
report_results > $report
report_wns -digits 1 >> $report
report_tns -digits 1 >> $report
report_design_area >> $report
report_memories >> $report
report_checks -path_count [setting SYNTH_PATHS] -digits 1 >> $report
report_checks -path_count [setting SYNTH_ENDPOINTS] -format end -digits 1 > $out_dir/$top.endpoints.rpt
report_estimate -path_count 4 > $out_dir/$top.estimate.rpt
report_cell_usage > $out_dir/$top.cells.rpt
report_cell_usage -flat >> $out_dir/$top.cells.rpt

# Worst paths into each instance of the top
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[regexp {^([^.]+)\.} $name -> unit]} {
    dict set units $unit 1
  }
}
set unit_report $out_dir/$top.units.rpt
set fh [open $unit_report w]
puts $fh "Worst paths into each instance of $top"
close $fh
foreach unit [lsort [dict keys $units]] {
  set fh [open $unit_report a]
  puts $fh "\nUnit $unit"
  close $fh
  report_checks -to [get_cells $unit.*] -path_count [setting SYNTH_UNIT_PATHS] -format end -digits 1 >> $unit_report
  report_checks -to [get_cells $unit.*] -digits 1 >> $unit_report
}

set macros [get_cells -quiet -filter "is_macro == true" *]
set fh [open $report a]
puts $fh "macros [llength $macros]"
close $fh

write_netlist $out_dir/$top.v
