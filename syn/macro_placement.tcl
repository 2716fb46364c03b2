# Tile placement

# Stack the tiles in columns, and turn each pair of columns so that their
# pin edges face one channel of standard cells. Pairs repeat every 43.2 um,
# eight pitches of the M5 power straps, so every pair meets the power grid
# alike. The stack height is the one that makes the array closest to square,
# which is two for eight tiles or six.
set channel_width 20.0
set pair_pitch 43.2
set stack_gap 4.0

# The tile's M4 pins end 24 nm short of its M4 supply stripes. A via from an
# M5 track that lies on the inner half of a pin breaks the spacing to the
# stripe, and so does an M4 line end on an M4 grid line 3 or 9 nm inside the
# pin edge, or 21 nm inside it, 3 nm short of the pin's inner end. The router
# left a hundred or more violations at every such column, and none where the
# grid line lay 15, 27 or 33 nm inside. Each tile is therefore moved so that
# an M5 track lies 12 nm outside its pin edge, and no M4 grid line lies within
# 12 nm inside the pin edge or within 6 nm of the pin's inner end.
set access_layer M5
set pin_layer M4
set track_outside 0.012
set line_end_clearance 0.012
set pin_depth 0.024
set inner_end_clearance 0.006

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

set tech [ord::get_db_tech]
set track_x [[$block findTrackGrid [$tech findLayer $access_layer]] getGridX]
set track_origin [lindex $track_x 0]
set track_pitch [expr {[lindex $track_x 1] - $track_origin}]
set grid_x [[$block findTrackGrid [$tech findLayer $pin_layer]] getGridX]
set grid_origin [lindex $grid_x 0]
set grid_pitch [expr {[lindex $grid_x 1] - $grid_origin}]
set track_step [expr {round($track_outside * $dbu)}]
set clearance [expr {round($line_end_clearance * $dbu)}]
set depth [expr {round($pin_depth * $dbu)}]
set inner_clearance [expr {round($inner_end_clearance * $dbu)}]

proc modulo {value pitch} {
  return [expr {($value % $pitch + $pitch) % $pitch}]
}

# Move x (dbu) down to the nearest value that is congruent to target
proc snap_to_track {x target pitch} {
  return [expr {$x - [modulo [expr {$x - $target}] $pitch]}]
}

# Check a pin edge whose pins lie on the side given by direction (1 or -1)
proc pin_edge_fits {edge direction} {
  global track_origin track_pitch grid_origin grid_pitch track_step clearance
  global depth inner_clearance
  if {[modulo [expr {$edge - $direction * $track_step - $track_origin}] $track_pitch] != 0} {
    return 0
  }
  set inside [modulo [expr {$direction * ($grid_origin - $edge)}] $grid_pitch]
  if {$inside > $depth - $inner_clearance && $inside <= $depth} {
    return 0
  }
  return [expr {$inside >= $clearance}]
}

# Move a pin edge down to the nearest position that fits
proc fit_pin_edge {edge direction} {
  global track_pitch grid_pitch
  set limit [expr {$edge - 4 * $track_pitch * $grid_pitch}]
  for {set x $edge} {$x > $limit} {incr x -1} {
    if {[pin_edge_fits $x $direction]} {
      return $x
    }
  }
  error "no position near $edge fits the tile pins"
}

# Collect the tiles in name order, so each copy's tiles share a pair
set tiles [list]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend tiles [$inst getName]
  }
}
set tiles [lsort -dictionary $tiles]
if {[llength $tiles] == 0} {
  return
}

set master [[$block findInst [lindex $tiles 0]] getMaster]
set tile_width [expr {double([$master getWidth]) / $dbu}]
set tile_height [expr {double([$master getHeight]) / $dbu}]
set pair_width [expr {2 * $tile_width + $channel_width}]

# Return the width and height of the array for a stack height
proc array_size {count stack} {
  global pair_pitch pair_width tile_height stack_gap
  set columns [expr {($count + $stack - 1) / $stack}]
  set pairs [expr {($columns + 1) / 2}]
  set width [expr {($pairs - 1) * $pair_pitch + $pair_width}]
  set height [expr {$stack * $tile_height + ($stack - 1) * $stack_gap}]
  return [list $width $height]
}

# Pick the stack height, the lower one on a tie
set stack 1
set best_ratio {}
for {set trial 1} {$trial <= [llength $tiles]} {incr trial} {
  lassign [array_size [llength $tiles] $trial] width height
  set ratio [expr {max($width, $height) / min($width, $height)}]
  if {$best_ratio eq {} || $ratio < $best_ratio} {
    set stack $trial
    set best_ratio $ratio
  }
}
lassign [array_size [llength $tiles] $stack] total_width total_height
puts "Tile array: [llength $tiles] tiles, $stack high, $total_width by $total_height um"

# Center the pairs in the core
set start_x [expr {$core_x + ($core_width - $total_width) / 2}]
set start_y [expr {$core_y + ($core_height - $total_height) / 2}]
if {$start_x < $core_x || $start_y < $core_y} {
  error "the tiles need a core of at least $total_width by $total_height um"
}

# Place the left column of a pair mirrored, so its pins face right
set index 0
foreach name $tiles {
  set column [expr {$index / $stack}]
  set row [expr {$index % $stack}]
  set pair [expr {$column / 2}]
  set pair_x [expr {$start_x + $pair * $pair_pitch}]
  if {$column % 2 == 0} {
    set x $pair_x
    set orientation MY
  } else {
    set x [expr {$pair_x + $tile_width + $channel_width}]
    set orientation R0
  }
  set y [expr {$start_y + $row * ($tile_height + $stack_gap)}]

  # Put the pin edge beside an access track, and the pins on M4 tracks
  set x_dbu [expr {round($x * $dbu)}]
  set width_dbu [$master getWidth]
  if {$orientation eq "R0"} {
    set x_dbu [fit_pin_edge $x_dbu 1]
  } else {
    set x_dbu [expr {[fit_pin_edge [expr {$x_dbu + $width_dbu}] -1] - $width_dbu}]
  }
  set y_dbu [snap_to_track [expr {round($y * $dbu)}] 0 $track_pitch]
  set location [list [expr {double($x_dbu) / $dbu}] [expr {double($y_dbu) / $dbu}]]
  place_macro -macro_name $name -location $location -orientation $orientation -exact
  incr index
}
