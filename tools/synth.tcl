# Synthesis of one build in gatesyn

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth: $name is not set"
    exit 1
  }
  return [string trim $::env($name)]
}

proc optional_setting {name default} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    return $default
  }
  return [string trim $::env($name)]
}

# Expand a file list, with nested -f lists relative to the repository root
proc read_file_list {list_file} {
  if {![file isfile $list_file]} {
    puts stderr "synth: missing file list $list_file"
    exit 1
  }
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  set files {}
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    lappend words {*}[string trim $line]
  }
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend files {*}[read_file_list [lindex $words $index]]
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      puts stderr "synth: $list_file: option $word is not understood"
      exit 1
    } else {
      if {![file isfile $word]} {
        puts stderr "synth: $list_file names missing file $word"
        exit 1
      }
      lappend files $word
    }
    incr index
  }
  return $files
}

set top [setting HN_SYNTH_TOP]
set out_dir [setting HN_SYNTH_OUT]
set sdc_file [setting HN_SYNTH_SDC]
set libraries [setting HN_SYNTH_LIBS]
set file_lists [setting HN_SYNTH_FILE_LISTS]
set parameters [optional_setting HN_SYNTH_PARAMS ""]
set defines [optional_setting HN_SYNTH_DEFINES ""]
set dont_use [optional_setting HN_SYNTH_DONT_USE ""]
set threads [optional_setting HN_SYNTH_THREADS 1]
set path_count [optional_setting HN_SYNTH_PATHS 20]
set reset_input [optional_setting HN_SYNTH_RESET ""]
set keep_modules [optional_setting HN_SYNTH_KEEP_MODULES 0]

file mkdir $out_dir
file mkdir $out_dir/stages
puts "synth: $top $parameters into $out_dir"

# Read the cell libraries, macros last
foreach library $libraries {
  if {![file isfile $library]} {
    puts stderr "synth: missing library $library"
    exit 1
  }
  read_liberty $library
}
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# Name the sources
set sources {}
foreach list_file $file_lists {
  lappend sources {*}[read_file_list $list_file]
}
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources

if {$reset_input ne ""} {
  set_reset_inputs $reset_input
}

# Group the cells by module for per-unit counts; logic is still optimised across the borders
if {$keep_modules} {
  set_keep_hierarchy -all -across
}

# Keep register polarity, so that equivalence holds register for register
set_design_rules -same_polarity
set_thread_count $threads

# Build against the constraints
read_sdc $sdc_file
synthesize -stages $out_dir/stages

# Write the netlist and reports
write_netlist $out_dir/$top.v
if {$keep_modules} {
  write_netlist -flat -paths $out_dir/${top}_paths.v
}
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_checks -path_delay max -path_count $path_count -group_path_count $path_count \
  -format full > $out_dir/setup_paths.rpt
report_checks -path_delay max -path_count 1000000 -group_path_count 1000000 -slack_max 0 \
  -format end > $out_dir/setup_failing.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_tns -max > $out_dir/tns.rpt
report_memories > $out_dir/memories.rpt

# Summarize the build, slack in picoseconds at the slow corner
proc read_report {file} {
  set channel [open $file r]
  set lines {}
  foreach line [split [read $channel] "\n"] {
    if {[string trim $line] ne "" && [string index $line 0] ne "#"} {
      lappend lines $line
    }
  }
  close $channel
  return $lines
}

set results [dict create]
foreach line [read_report $out_dir/results.rpt] {
  if {[regexp {^(cells|registers|area|worst slack) (\S+)$} $line -> key value]} {
    dict set results $key $value
  }
}
foreach key {cells registers area {worst slack}} {
  if {![dict exists $results $key]} {
    puts stderr "synth: no '$key' line in $out_dir/results.rpt"
    exit 1
  }
}
set worst [dict get $results {worst slack}]
set failing 0
foreach line [read_report $out_dir/setup_failing.rpt] {
  if {[string match "Endpoint *" $line]} {
    incr failing
  } elseif {![string match -nocase "*no path is found*" $line]} {
    puts stderr "synth: unparsed line in $out_dir/setup_failing.rpt: $line"
    exit 1
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary "top $top $parameters"
puts $summary "cells [dict get $results cells]"
puts $summary "registers [dict get $results registers]"
puts $summary "area_um2 [dict get $results area]"
puts $summary "worst_setup_slack_ps $worst"
puts $summary "failing_endpoints $failing"
close $summary
puts "synth: [dict get $results cells] cells, area [dict get $results area] um2"
puts "synth: worst setup slack $worst ps, $failing failing endpoints"
