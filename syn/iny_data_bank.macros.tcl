# Places the data array macros of iny_data_bank in two columns that face each other across the logic.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set edge_gap 2.0   ;# core edge to a column
set macro_gap 4.0  ;# the row halo of both neighbours

# ARRAY MACROS BY ROW AND COLUMN
# Columns 0 and 1 of a row are fakeram7_256x256, column 2 is the fakeram_256x64 of the check bits.
set found 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue
  set name [$inst getName]
  if {![regexp {g_row\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> row col]} {
    error "iny_data_bank.macros.tcl: macro $name is not a row and column of the array"
  }
  set macro($row,$col) $inst
  incr found
}

# Bottom to top. The two data macros of a row stand at the same height across the channel, and
# the check-bit macros are in the middle of the columns.
set columns {
  left  {0,0 1,0 0,2 1,2 2,0 3,0}
  right {0,1 1,1 2,2 3,2 2,1 3,1}
}
set expected 0
foreach {side keys} $columns {
  foreach key $keys {
    if {![info exists macro($key)]} {
      error "iny_data_bank.macros.tcl: no macro for row and column $key"
    }
    incr expected
  }
}
if {$found != $expected} {
  error "iny_data_bank.macros.tcl: $found macros, the columns hold $expected"
}

# PLACEMENT
# The pins of these macros are on their left edge. The left column is mirrored so that both columns
# show their pins to the channel, and every macro of a column has its pin edge on the same line.
foreach {side keys} $columns {
  set height [expr {$macro_gap * ([llength $keys] - 1)}]
  foreach key $keys {
    set height [expr {$height + [[$macro($key) getMaster] getHeight] / double($dbu)}]
  }
  if {$height > $core_uy - $core_ly - 2 * $edge_gap} {
    error "iny_data_bank.macros.tcl: the $side column is $height um high, more than the core"
  }
  set y [expr {$core_ly + ($core_uy - $core_ly - $height) / 2.0}]
  set column_width 0.0
  foreach key $keys {
    set column_width [expr {max($column_width, [[$macro($key) getMaster] getWidth] / double($dbu))}]
  }
  foreach key $keys {
    set inst $macro($key)
    set width [expr {[[$inst getMaster] getWidth] / double($dbu)}]
    if {$side eq "left"} {
      set x [expr {$core_lx + $edge_gap + $column_width - $width}]
      set orient MY
    } else {
      set x [expr {$core_ux - $edge_gap - $column_width}]
      set orient R0
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
    set box [$inst getBBox]
    puts [format "iny macro %s %s at %.3f %.3f to %.3f %.3f" [$inst getName] $orient \
      [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
      [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
    set y [expr {$y + [[$inst getMaster] getHeight] / double($dbu) + $macro_gap}]
  }
}
