# Register-file macros have every signal pin on one long edge. They are
# stacked edge to edge in a column against the right side of the core with
# that edge facing the cells, so no pin edge ever faces another macro. A unit
# with more macros than one column holds gets a second column, mirrored, on
# the left side. The channel in front of the pins is the row halo of the
# config (MACRO_ROWS_HALO_X).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set core_bottom [$core yMin]
set core_top [$core yMax]

# Other macros, such as laid-out units held as blocks, are left to the macro
# placer, which keeps clear of these columns.
set macros {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# COLUMNS
set columns {}
set column {}
set column_height 0
foreach inst $macros {
  set height [[$inst getMaster] getHeight]
  if {$column_height + $height > $core_top - $core_bottom} {
    if {[llength $column] == 0} {
      error "macro_place.tcl: [$inst getName] is taller than the core"
    }
    lappend columns $column
    set column {}
    set column_height 0
  }
  lappend column $inst
  incr column_height $height
}
if {[llength $column] > 0} {
  lappend columns $column
}
if {[llength $columns] > 2} {
  error "macro_place.tcl: [llength $macros] macros need [llength $columns] columns, and the core has room for two"
}

# PIN ACCESS
# With MACRO_PIN_TRACK_OFFSET set, a column is moved toward the cells by less
# than one M5 pitch, so that an M5 track runs that far outside the pin edge.
# The supply rails of these macros start 48 nm inside that edge on M4, and a
# via from a pin up to a track that runs just inside the edge reaches within
# the M4 spacing of a rail, which the router cannot repair.
set pin_track_offset ""
set pin_tracks {}
if {[info exists ::env(MACRO_PIN_TRACK_OFFSET)]} {
  set pin_track_offset [expr {round($::env(MACRO_PIN_TRACK_OFFSET) * $dbu)}]
  set pin_tracks [lsort -integer [[$block findTrackGrid \
    [[ord::get_db_tech] findLayer M5]] getGridX]]
}

# PLACEMENT
# Rows are 0.27 um high, so each column starts on a row boundary.
set row_height [expr {round(0.27 * $dbu)}]
foreach column $columns side {right left} {
  if {$column eq ""} {
    continue
  }
  set column_height 0
  foreach inst $column {
    incr column_height [[$inst getMaster] getHeight]
  }
  set y [expr {$core_bottom + ($core_top - $core_bottom - $column_height) / 2}]
  set y [expr {$core_bottom + (($y - $core_bottom) / $row_height) * $row_height}]
  foreach inst $column {
    set master [$inst getMaster]
    if {$side eq "right"} {
      set x [expr {$core_right - [$master getWidth]}]
      set orientation R0
      if {$pin_track_offset ne ""} {
        set track [lindex $pin_tracks 0]
        foreach position $pin_tracks {
          if {$position > $x - $pin_track_offset} {
            break
          }
          set track $position
        }
        set x [expr {$track + $pin_track_offset}]
      }
    } else {
      set x $core_left
      set orientation MY
      if {$pin_track_offset ne ""} {
        set edge [expr {$x + [$master getWidth]}]
        foreach position $pin_tracks {
          if {$position >= $edge + $pin_track_offset} {
            set x [expr {$position - $pin_track_offset - [$master getWidth]}]
            break
          }
        }
      }
    }
    place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] \
      [expr {double($y) / $dbu}]] -orientation $orientation
    $inst setPlacementStatus LOCKED
    set box [$inst getBBox]
    puts [format "macro_place.tcl: %s %s at %.3f %.3f" [$inst getName] $orientation \
      [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}]]
    incr y [$master getHeight]
  }
}
