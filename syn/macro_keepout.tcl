# M5 keepout over the pin edge of every macro
#
# The register file pins sit 0.024 um from the ground rails of M4, so a via
# dropped on a pin breaks spacing. With M5 blocked over the pin edge the router
# reaches each pin along M4 from the channel. This runs after the power grid
# so that the grid keeps its stripes.
set keepout 0.3

set block [ord::get_db_block]
set m5 [[[$block getDataBase] getTech] findLayer M5]
set margin [expr {round($keepout * [$block getDbUnitsPerMicron])}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue
  set box [$inst getBBox]
  odb::dbObstruction_create $block $m5 [expr {[$box xMin] - $margin}] [$box yMin] \
    [expr {[$box xMin] + $margin}] [$box yMax]
}
