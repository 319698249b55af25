# Macro regions of the whole design

# Keep the context memories on the top and left edges
# Placed flat, the whole design once had the macro placer put one of the 48
# context macros in the far corner of the die, some 860 um from the
# operand registers that its read data reaches in one cycle, and that path
# missed setup. The other context macros lay along the left part of the
# top edge and the lower left edge, as they do here. A region as wide as
# the unit drew the macros into the core, where they block the rows, so
# each macro gets a strip along one edge.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set strip 32.0
set top_region [list $core_lx [expr {$core_uy - $strip}] \
  [expr {$core_lx + 0.7 * ($core_ux - $core_lx)}] $core_uy]
set left_region [list $core_lx $core_ly [expr {$core_lx + $strip}] \
  [expr {$core_ly + 0.7 * ($core_uy - $core_ly)}]]

set bottom_region [list $core_lx $core_ly $core_ux [expr {$core_ly + $strip}]]
set right_top_region [list [expr {$core_lx + 0.7 * ($core_ux - $core_lx)}] \
  [expr {$core_uy - $strip}] $core_ux $core_uy]

# Give each macro its edge
# Two of the three context memories go on top and the third on the left,
# the store buffer along the bottom and the load buffer at the top right.
set guided 0
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[string match {u_ctx.g_mem\[2\].*} $name]} {
    set region $left_region
  } elseif {[string match "u_ctx.*" $name]} {
    set region $top_region
  } elseif {[string match "u_st.*" $name]} {
    set region $bottom_region
  } elseif {[string match "u_ld.*" $name]} {
    set region $right_top_region
  } else {
    continue
  }
  set_macro_guidance_region -macro_name $name -region $region
  incr guided
}
puts "macro regions: $guided macros drawn to the edges"
