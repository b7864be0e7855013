# V4 blocked along the pin edge of every register file

# The register-file pins are 24 nm squares on M4, 144 nm apart, with the M4 blockage of the macro
# 100 nm inside its edge. A V4 via dropped straight onto such a pin needs an M4 patch for the
# minimum area, and the patch runs into the blockage. Without V4 in a strip 40 nm outside to
# 100 nm inside the edge, every pin is left on M4 and the via lands outside the macro.
set block [ord::get_db_block]
set via_layer [[ord::get_db_tech] findLayer V4]
set outside [expr { round(0.04 * [$block getDbUnitsPerMicron]) }]
set inside [expr { round(0.1 * [$block getDbUnitsPerMicron]) }]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] || ![string match "fakeregfile*" [$master getName]] } {
    continue
  }
  set box [$inst getBBox]
  if { [$inst getOrient] in { MY R180 } } {
    set left [expr { [$box xMax] - $inside }]
    set right [expr { [$box xMax] + $outside }]
  } else {
    set left [expr { [$box xMin] - $outside }]
    set right [expr { [$box xMin] + $inside }]
  }
  odb::dbObstruction_create $block $via_layer $left [$box yMin] $right [$box yMax]
}
