# Macro rows in the middle of the core

# Place the macros in rows of one master after another, MACRO_ROW_WIDTH um wide
# at most, with MACRO_GAP_X and MACRO_GAP_Y um between them, and center the
# block in the core. The automatic macro placer put the configuration unit's
# RAMs against the die edge, and the buffers of the pins in front of them
# could not be legalized.
set block [ord::get_db_block]
set core [$block getCoreArea]
set site [[lindex [$block getRows] 0] getSite]
set site_width [$site getWidth]
set row_height [$site getHeight]
set row_width [ord::microns_to_dbu $::env(MACRO_ROW_WIDTH)]
set gap_x [ord::microns_to_dbu $::env(MACRO_GAP_X)]
set gap_y [ord::microns_to_dbu $::env(MACRO_GAP_Y)]

# Sort the macros by master and name
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [[$inst getMaster] getName] [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 1 $macros]
set macros [lsort -index 0 $macros]

# Fill rows from the bottom
set places {}
set x 0
set y 0
set shelf 0
set width 0
set master ""
foreach macro $macros {
  lassign $macro name inst_name inst
  set w [[$inst getMaster] getWidth]
  set h [[$inst getMaster] getHeight]
  if { $x > 0 && ($x + $w > $row_width || $name ne $master) } {
    set y [expr { $y + $shelf + $gap_y }]
    set x 0
    set shelf 0
  }
  lappend places [list $inst $x $y]
  set x [expr { $x + $w + $gap_x }]
  set shelf [expr { max($shelf, $h) }]
  set width [expr { max($width, $x - $gap_x) }]
  set master $name
}
set height [expr { $y + $shelf }]

# Center the rows on the placement grid
set origin_x [expr { ([$core xMin] + [$core xMax] - $width) / 2 }]
set origin_y [expr { ([$core yMin] + [$core yMax] - $height) / 2 }]
set origin_x [expr { [$core xMin] + ($origin_x - [$core xMin]) / $site_width * $site_width }]
set origin_y [expr { [$core yMin] + ($origin_y - [$core yMin]) / $row_height * $row_height }]
foreach place $places {
  lassign $place inst x y
  set x [expr { $origin_x + $x / $site_width * $site_width }]
  set y [expr { $origin_y + ($y + $row_height - 1) / $row_height * $row_height }]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
}
puts "Placed [llength $places] macros in a block of\
  [ord::dbu_to_microns $width] by [ord::dbu_to_microns $height] um"
