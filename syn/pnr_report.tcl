# Sign-off report of the routed design

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

# Time the reset release. The written constraints carry the checks' setting of the last stage that
# wrote them, so sign-off sets it itself.
set ::sta_recovery_removal_checks_enabled 1

set results_dir $::env(RESULTS_DIR)
set reports_dir $::env(REPORTS_DIR)
set summary_file $reports_dir/hn_signoff.txt
set failures {}

# Write the routed netlist for the equivalence check
write_verilog -remove_cells [find_physical_only_masters] $results_dir/hn_route.v

# Extract parasitics from the routed wires
if {![info exists ::env(RCX_RULES)] || ![file exists $::env(RCX_RULES)]} {
  puts "pnr: no extraction rules, cannot time the routed design"
  exit 1
}
define_process_corner -ext_model_index 0 X
set extracted [expr {![catch {extract_parasitics -ext_model_file $::env(RCX_RULES)} extract_message]}]
if {$extracted} {
  write_spef $results_dir/hn_route.spef
  read_spef $results_dir/hn_route.spef
} else {
  lappend failures "no extraction, so no timing: $extract_message"
}

# Count the logic cells and their area, without fill, tap and other physical-only cells
set block [ord::get_db_block]
set physical_masters {}
foreach master [find_physical_only_masters] {
  if {[llength [info commands $master]] > 0} {
    set master [$master getName]
  }
  dict set physical_masters $master 1
}
set cell_count 0
set macro_count 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_masters [$master getName]]} {
    continue
  }
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
if {$cell_count == 0} {
  puts "pnr: no logic cells in the routed design"
  exit 1
}

# Count signal nets without wires
set signal_nets 0
set unrouted_nets {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set connections [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$connections < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted_nets [$net getName]
  }
}
set routed_nets [expr {$signal_nets - [llength $unrouted_nets]}]
if {[llength $unrouted_nets] > 0} {
  lappend failures "[llength $unrouted_nets] unrouted nets, first [lindex $unrouted_nets 0]"
}

# Count the router's violations, from its metrics and from its report
set metrics_file $::env(LOG_DIR)/5_2_route.json
set drc_file $reports_dir/5_route_drc.rpt
foreach file [list $metrics_file $drc_file] {
  if {![file exists $file]} {
    puts "pnr: missing $file"
    exit 1
  }
}
set channel [open $metrics_file r]
set metrics [read $channel]
close $channel
if {![regexp {"detailedroute__route__drc_errors"\s*:\s*([0-9]+)} $metrics -> drc_count]} {
  puts "pnr: no violation count in $metrics_file"
  exit 1
}
set channel [open $drc_file r]
set drc_text [read $channel]
close $channel
set drc_listed 0
foreach line [split $drc_text "\n"] {
  if {[regexp {^\s*violation type:} $line]} {
    incr drc_listed
  } elseif {![regexp {^\s*$|^\s*(srcs|comment|bbox|layer)\s*[:=]} $line]} {
    puts "pnr: unparsed line in $drc_file: $line"
    exit 1
  }
}
if {$drc_listed > $drc_count} {
  set drc_count $drc_listed
}
if {$drc_count > 0} {
  lappend failures "$drc_count routing violations"
}

# Find the asynchronous set and reset pins that a signal drives, without those tied to a constant
set async_pins {}
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] ni {0 1}} {
    lappend async_pins $pin
  }
}
if {[llength $async_pins] == 0} {
  puts "pnr: no register has a driven asynchronous set or reset pin"
  exit 1
}

# Worst slack of the paths of one kind that end at the asynchronous pins, in ps
proc hn_async_worst_slack {pins delay corner} {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner -to $pins -group_path_count 1]
  if {[llength $path_ends] == 0} {
    return ""
  }
  set worst ""
  foreach path_end $path_ends {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# Time setup, hold, recovery and removal at the slow and fast corners; a layout that could not be
# extracted gets no corner lines, which fails its row
set corner_lines {}
set corner_names {}
if {!$extracted} {
  set corner_names_checked {}
} else {
  set corner_names_checked {WC BC}
}
foreach corner [sta::corners] {
  lappend corner_names [$corner name]
}
foreach name $corner_names_checked {
  if {$name ni $corner_names} {
    puts "pnr: no corner $name among $corner_names"
    exit 1
  }
}
foreach name $corner_names_checked {
  set setup [worst_slack -max -corner $name]
  set hold [worst_slack -min -corner $name]
  foreach slack [list $setup $hold] {
    if {![string is double -strict $slack] || abs($slack) > 1e20} {
      puts "pnr: no timed path at corner $name (slack $slack)"
      exit 1
    }
  }
  set recovery [hn_async_worst_slack $async_pins max $name]
  set removal [hn_async_worst_slack $async_pins min $name]
  foreach {check slack} [list recovery $recovery removal $removal] {
    if {![string is double -strict $slack] || abs($slack) > 1e20} {
      puts "pnr: no timed $check path at corner $name (slack '$slack')"
      exit 1
    }
  }
  lappend corner_lines [format "corner %s setup_ws %.1f hold_ws %.1f recovery_ws %.1f removal_ws %.1f" \
    $name $setup $hold $recovery $removal]
  if {$setup < 0} {
    lappend failures "setup slack $setup at corner $name"
  }
  if {$hold < 0} {
    lappend failures "hold slack $hold at corner $name"
  }
  if {$recovery < 0} {
    lappend failures "recovery slack $recovery at corner $name"
  }
  if {$removal < 0} {
    lappend failures "removal slack $removal at corner $name"
  }
  report_checks -path_delay max -corner $name -group_path_count 10 -format full_clock_expanded \
    -fields {slew cap fanout} > $reports_dir/hn_setup_$name.rpt
  report_checks -path_delay min -corner $name -group_path_count 10 -format full_clock_expanded \
    -fields {slew cap fanout} > $reports_dir/hn_hold_$name.rpt
  report_checks -path_delay max -corner $name -to $async_pins -group_path_count 10 \
    -format full_clock_expanded -fields {slew cap fanout} > $reports_dir/hn_recovery_$name.rpt
  report_checks -path_delay min -corner $name -to $async_pins -group_path_count 10 \
    -format full_clock_expanded -fields {slew cap fanout} > $reports_dir/hn_removal_$name.rpt
}

# Count the driven asynchronous pins that no check reaches
set untimed_async_pins {}
if {$extracted} {
  foreach pin $async_pins {
    set slack [get_property $pin slack_max]
    if {![string is double -strict $slack] || abs($slack) > 1e20} {
      lappend untimed_async_pins [get_full_name $pin]
    }
  }
}
if {[llength $untimed_async_pins] > 0} {
  lappend failures "[llength $untimed_async_pins] untimed asynchronous pins, first\
    [lindex $untimed_async_pins 0]"
}

# Read the check of the merged GDS that the finish stage streamed out
set gds_report $reports_dir/hn_gds.txt
set gds_line "gds missing"
if {[file exists $gds_report]} {
  set channel [open $gds_report r]
  set gds_line [string trim [gets $channel]]
  close $channel
}
if {![regexp {^gds \S+ bytes [1-9][0-9]* top \S+ instances [1-9][0-9]* empty_masters 0 } $gds_line]} {
  lappend failures "merged GDS missing or empty: $gds_line"
}

# Write the summary
set channel [open $summary_file w]
puts $channel "design $::env(DESIGN_NAME)"
puts $channel "instances [llength [$block getInsts]]"
puts $channel "cells $cell_count"
puts $channel "macros $macro_count"
puts $channel [format "area_um2 %.1f" $cell_area]
puts $channel "signal_nets $signal_nets"
puts $channel "routed_nets $routed_nets"
puts $channel "drc_violations $drc_count"
puts $channel "async_pins [llength $async_pins]"
puts $channel "async_pins_untimed [llength $untimed_async_pins]"
foreach line $corner_lines {
  puts $channel $line
}
puts $channel $gds_line
puts $channel "result [expr {[llength $failures] == 0 ? "pass" : "fail"}]"
close $channel

set channel [open $summary_file r]
puts -nonewline [read $channel]
close $channel
foreach failure $failures {
  puts "pnr: $failure"
}
exit [expr {[llength $failures] == 0 ? 0 : 1}]
