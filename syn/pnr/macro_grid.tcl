# Macro origins on the routing grid, run after macro placement
#
# The macro pins sit on M4 at the macro's left edge. Where the macro placer
# leaves a pin between two M5 tracks, or mirrors the macro so that the pins
# face right, the router cannot reach the pins without a spacing fault to the
# macro's M4 blockage. Each macro is therefore turned to R0 and moved left
# to the nearest origin that is a whole number of grid steps from a placement
# that routed cleanly.

set grid_step 0.144
set grid_origin 0.136

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
        continue
    }
    lassign [$inst getLocation] x y
    set x_um [expr {double($x) / $dbu}]
    set steps [expr {floor(($x_um - $grid_origin) / $grid_step)}]
    set snapped [expr {round(($grid_origin + $steps * $grid_step) * $dbu)}]
    $inst setPlacementStatus PLACED
    $inst setOrient R0
    $inst setLocation $snapped $y
    $inst setPlacementStatus FIRM
    puts "macro_grid: [$inst getName] at [expr {double($snapped) / $dbu}] [expr {double($y) / $dbu}] R0"
}
