# macro placement of ldb_cd_bulk

# The inverse transforms take the middle column with the lanes in a block of 4 by 4 on
# either side, because a lane output goes through logic in the inverse transform before its
# first register. The forward transforms only feed lane registers and take the top corners.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set center_x [expr {([$core xMin] + [$core xMax]) / 2}]
set center_y [expr {([$core yMin] + [$core yMax]) / 2}]
set edge [expr {10 * $dbu}]
set gap [expr {25 * $dbu}]
set lane_gap [expr {18 * $dbu}]
set ifft_gap [expr {20 * $dbu}]

# place_macro puts the pins of a block on the routing tracks
proc place_at {inst x y} {
  global dbu
  place_macro -macro_name [$inst getName] -location [list [expr {$x / $dbu}] [expr {$y / $dbu}]] \
    -orientation R0
  $inst setPlacementStatus FIRM
}

# inverse transforms
set ifft_width 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] ne "ldb_ifft"} { continue }
  set ifft_width [$master getWidth]
  set x [expr {$center_x - $ifft_width / 2}]
  if {[string match *u_ifft_x* [$inst getName]]} {
    place_at $inst $x [expr {$center_y + $ifft_gap}]
  } else {
    place_at $inst $x [expr {$center_y - $ifft_gap - [$master getHeight]}]
  }
}

# multiplier lanes
# Word 0 goes to the bin0 pins on the lower edge of each inverse transform and word 1 to
# the bin1 pins on the upper edge, so word 0 takes the lower two rows and word 1 the upper.
set lane_top 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] ne "ldb_cd_mult_lane"} { continue }
  if {![regexp {gen_word\\?\[(\d+)\\?\]\.gen_lane\\?\[(\d+)\\?\]} [$inst getName] -> word lane]} {
    error "macro placement: unknown lane [$inst getName]"
  }
  set size [$master getWidth]
  set pitch [expr {$size + $lane_gap}]
  set column [expr {$lane % 4}]
  set row [expr {2 * $word + ($lane % 8) / 4}]
  set y [expr {$center_y - 2 * $pitch + $lane_gap / 2 + $row * $pitch}]
  if {$lane < 8} {
    set x [expr {$center_x - $ifft_width / 2 - $gap - $size - $column * $pitch}]
  } else {
    set x [expr {$center_x + $ifft_width / 2 + $gap + $column * $pitch}]
  }
  place_at $inst $x $y
  set lane_top [expr {max($lane_top, $y + $size)}]
}

# forward transforms
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] ne "ldb_fft"} { continue }
  set y [expr {[$core yMax] - $edge - [$master getHeight]}]
  if {$y < $lane_top + $gap} { error "macro placement: core too small for ldb_fft" }
  if {[string match *u_fft_x* [$inst getName]]} {
    place_at $inst [expr {[$core xMin] + $edge}] $y
  } else {
    place_at $inst [expr {[$core xMax] - $edge - [$master getWidth]}] $y
  }
}
