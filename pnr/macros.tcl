# ============================================================================
# macros.tcl : data bank macros in walls facing the cells
# ============================================================================

# The data bank macros are stacked in four columns: one at each side of the
# core and two back to back in the middle. Every macro has its pins on one
# edge, which is turned towards the cells, so the 512 data pins of each
# macro reach the logic without a channel. The other macros are left to the
# macro placer.
set bank_master fakeram7_256x256

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_left   [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right  [expr {double([$core xMax]) / $dbu}]
set core_top    [expr {double([$core yMax]) / $dbu}]

# Macros meet back to back or edge to edge, never pins to a macro.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap [expr {2 * $halo_y}]

set banks {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq $bank_master} {
    lappend banks [$inst getName]
    set master [$inst getMaster]
  }
}
if {[llength $banks] == 0} {
  return
}
set banks [lsort -dictionary $banks]
set width  [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

# Column capacity
set core_height [expr {$core_top - $core_bottom}]
set per_column  [expr {int(($core_height + $gap) / ($height + $gap))}]
set wall_count  [expr {min($per_column, ([llength $banks] + 3) / 4)}]
set spine_count [expr {[llength $banks] - 2 * $wall_count}]
set spine_left  [expr {($spine_count + 1) / 2}]
set spine_right [expr {$spine_count - $spine_left}]
if {$wall_count == 0 || $spine_left > $per_column} {
  error "macros.tcl: [llength $banks] macros of $height um do not fit a core of $core_height um"
}

# Columns: left edge, count, orientation
set middle [expr {($core_left + $core_right) / 2.0}]
set columns [list \
  [list $core_left                                 $wall_count  MY] \
  [list [expr {$middle - $halo_y - $width}]        $spine_left  R0] \
  [list [expr {$middle + $halo_y}]                 $spine_right MY] \
  [list [expr {$core_right - $width}]              $wall_count  R0]]

set next 0
foreach column $columns {
  lassign $column x count orientation
  set stack [expr {$count * $height + ($count - 1) * $gap}]
  set y [expr {$core_bottom + ($core_height - $stack) / 2.0}]
  for {set i 0} {$i < $count} {incr i} {
    place_macro -macro_name [lindex $banks $next] -location [list $x $y] \
      -orientation $orientation
    incr next
    set y [expr {$y + $height + $gap}]
  }
}
puts "macros.tcl: $next $bank_master macros in walls of $wall_count and a spine of $spine_left and $spine_right"
