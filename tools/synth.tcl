# ============================================================================
# synth.tcl : gatesyn synthesis of one top with timing reports
# ============================================================================
# Usage: gatesyn synth.tcl -top T -f LIST -sdc SDC... -out DIR [-lib L]... [-models LIST]... [...]

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
set top      ""
set file_list ""
set sdc_files {}
set out_dir  ""
set threads  1
set libs     {}
set lefs     {}
set dont_use {}
set boxes    {}
set focus    {}
set resets   {}
set models   {}
set params   {}
set stages   ""

foreach {key value} $argv {
  switch -- $key {
    -top      { set top $value }
    -f        { set file_list $value }
    -sdc      { lappend sdc_files $value }
    -out      { set out_dir $value }
    -threads  { set threads $value }
    -lib      { lappend libs $value }
    -lef      { lappend lefs $value }
    -dont_use { lappend dont_use $value }
    -blackbox { lappend boxes $value }
    -focus    { lappend focus $value }
    -reset    { lappend resets $value }
    -models   { lappend models $value }
    -param    { lappend params $value }
    -stages   { set stages $value }
    default   { puts stderr "synth.tcl: unknown argument $key"; exit 2 }
  }
}
foreach {name value} [list -top $top -f $file_list -sdc $sdc_files -out $out_dir] {
  if {$value eq ""} { puts stderr "synth.tcl: $name is required"; exit 2 }
}
if {[llength $libs] == 0} { puts stderr "synth.tcl: no -lib given"; exit 2 }

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Only plain paths, +incdir+ and nested -f lists are taken, so that a list
# with other options stops the run instead of being half read. A nested list
# named by -models holds simulation views of macros, which come from their
# Liberty here, and is skipped.
set sources  {}
set includes {}

proc read_file_list {file_list} {
  global sources includes models
  set handle [open $file_list r]
  set lines [split [read $handle] "\n"]
  close $handle
  foreach line $lines {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} { continue }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] { lappend includes $dir }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      if {$nested ni $models} { read_file_list $nested }
    } elseif {[string index $line 0] in {- +}} {
      puts stderr "synth.tcl: $file_list: option not handled: $line"
      exit 2
    } else {
      lappend sources $line
    }
  }
}
read_file_list $file_list

# ----------------------------------------------------------------------------
# Libraries and settings
# ----------------------------------------------------------------------------
set_thread_count $threads
read_liberty {*}$libs
if {[llength $lefs] > 0} { read_lef {*}$lefs }
foreach pattern $dont_use { set_dont_use $pattern }

set rtl_options [list -top $top]
foreach dir $includes { lappend rtl_options -include $dir }
foreach box $boxes { lappend rtl_options -blackbox $box }
foreach param $params { lappend rtl_options -parameter $param }
read_rtl {*}$rtl_options {*}$sources
set_design_rules -same_polarity
if {[llength $resets] > 0} { set_reset_inputs $resets }

foreach sdc_file $sdc_files { read_sdc $sdc_file }

# ----------------------------------------------------------------------------
# Build and reports
# ----------------------------------------------------------------------------
# The inner stages guide the equivalence check of the routed netlist
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results                            > $out_dir/results.txt
report_design_area                        > $out_dir/area.txt
report_cell_usage                         > $out_dir/cells.txt
report_estimate -path_count 4             > $out_dir/estimate.txt
report_checks -path_count 20 -format end  > $out_dir/endpoints.txt
report_checks -path_count 3               > $out_dir/paths.txt
report_memories                           > $out_dir/memories.txt

# Worst path into each group of registers named by -focus, written as
# TO or FROM>TO
set index 0
foreach pattern $focus {
  incr index
  set ends [split $pattern >]
  set options {}
  foreach side [lrange {-to -from} 0 [expr {[llength $ends] - 1}]] \
          name [lreverse $ends] {
    set cells [get_cells $name]
    if {[llength $cells] == 0} {
      puts stderr "synth.tcl: no register matches $name"
      exit 1
    }
    lappend options $side $cells
  }
  report_checks {*}$options -path_count 1 > $out_dir/focus_$index.txt
}
