# Macro pins between vertical tracks

# Shift each macro sideways, by less than one common track period, so that its pins on M4 lie
# between the vertical tracks of M3 and M5. The register file macros have a pin every 0.144 um
# along one edge, 0.024 um from their own supply straps and 0.1 um from their M4 obstruction. A
# via dropped onto such a pin from a track that crosses it leaves M4 metal too close to those
# shapes, and the router cannot mend it. A wire that reaches the pin from outside routes clean.
set hn_block [ord::get_db_block]
set hn_tech [ord::get_db_tech]
set hn_track_layers {M3 M5}

# Read the origin and pitch of each vertical track grid
set hn_grids {}
foreach layer_name $hn_track_layers {
  set layer [$hn_tech findLayer $layer_name]
  set grid [$hn_block findTrackGrid $layer]
  if {$grid eq "NULL" || $grid eq ""} {
    error "post_macro_place.tcl: no tracks on $layer_name"
  }
  set track_x [$grid getGridX]
  set origin [lindex $track_x 0]
  lappend hn_grids [list $origin [expr {[lindex $track_x 1] - $origin}]]
}

# Distance from the nearest track of one grid to a pin span, or -1 where a track crosses it
proc hn_track_clearance {left right origin pitch} {
  set below [expr {$origin + (($left - $origin) / $pitch) * $pitch}]
  if {$below < $left - $pitch} {
    set below [expr {$below + $pitch}]
  }
  set clearance ""
  for {set track $below} {$track <= $right + $pitch} {incr track $pitch} {
    if {$track >= $left && $track <= $right} {
      return -1
    }
    set distance [expr {min(abs($track - $left), abs($track - $right))}]
    if {$clearance eq "" || $distance < $clearance} {
      set clearance $distance
    }
  }
  return $clearance
}

# Smallest clearance of a set of pin spans, shifted, over every grid
proc hn_spans_clearance {spans shift grids} {
  set worst ""
  foreach span $spans {
    lassign $span left right
    foreach grid $grids {
      lassign $grid origin pitch
      set clearance [hn_track_clearance [expr {$left + $shift}] [expr {$right + $shift}] $origin $pitch]
      if {$worst eq "" || $clearance < $worst} {
        set worst $clearance
      }
    }
  }
  return $worst
}

# Search one common period of the grids
set hn_period 1
foreach grid $hn_grids {
  set pitch [lindex $grid 1]
  set a $hn_period
  set b $pitch
  while {$b != 0} {
    set t [expr {$a % $b}]
    set a $b
    set b $t
  }
  set hn_period [expr {$hn_period * $pitch / $a}]
}

# Move each macro to the nearest shift with the widest clearance
set hn_moved 0
foreach inst [$hn_block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set spans {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    set span [list [$box xMin] [$box xMax]]
    if {[lsearch -exact $spans $span] < 0} {
      lappend spans $span
    }
  }
  if {[llength $spans] == 0} {
    continue
  }

  set best_shift 0
  set best_clearance [hn_spans_clearance $spans 0 $hn_grids]
  for {set step 1} {$step <= $hn_period / 2} {incr step} {
    foreach shift [list $step [expr {-$step}]] {
      set clearance [hn_spans_clearance $spans $shift $hn_grids]
      if {$clearance > $best_clearance} {
        set best_shift $shift
        set best_clearance $clearance
      }
    }
  }
  if {$best_clearance < 0} {
    error "post_macro_place.tcl: [$inst getName] has no shift that keeps its pins off the tracks"
  }

  if {$best_shift != 0} {
    set status [$inst getPlacementStatus]
    set location [$inst getLocation]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[lindex $location 0] + $best_shift}] [lindex $location 1]
    $inst setPlacementStatus $status
    incr hn_moved
  }
  puts "post_macro_place.tcl: [$inst getName] shifted by $best_shift dbu, pins $best_clearance dbu\
    from the nearest track"
}
puts "post_macro_place.tcl: $hn_moved macros shifted"
