# =============================================================================
# macro_rows.tcl : macros in rows from the lower left corner
# =============================================================================
# Macros are placed side by side in name order, each with its halo, filling a
# row of the core before the next row is started above it. The standard cells
# take the rest of the core as one block above and beside the rows.
set block   [ord::get_db_block]
set core    [$block getCoreArea]
set dbu     [$block getDbUnitsPerMicron]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Rows from the bottom
set x [expr {$core_lx + $halo_x}]
set y [expr {$core_ly + $halo_y}]
foreach macro $macros {
  lassign $macro name inst
  set master [$inst getMaster]
  set width  [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {$x + $width + $halo_x > $core_ux} {
    set x [expr {$core_lx + $halo_x}]
    set y [expr {$y + $height + 2 * $halo_y}]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set x [expr {$x + $width + 2 * $halo_x}]
}
