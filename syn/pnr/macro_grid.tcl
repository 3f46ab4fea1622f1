# Macro origins on the routing grid, run after macro placement
#
# The macro pins sit on M4 at the macro's edge. Where the macro placer left
# them, three of the five macros of lnt_meas (mirrored, or at other origins)
# kept some 290 spacing faults between the wires to their pins and the
# macro's M4 blockage after every router iteration. Turned to R0 and moved
# onto the grid of origins below, which holds 65.08 um, where an R0 macro had
# routed clean, all five routed without a fault. Each macro moves left to the
# nearest such origin, or right at the left edge of the core.

set grid_step 0.144
set grid_origin 0.136

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_left [[$block getCoreArea] xMin]
foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
        continue
    }
    lassign [$inst getLocation] x y
    set x_um [expr {double($x) / $dbu}]
    set steps [expr {floor(($x_um - $grid_origin) / $grid_step)}]
    set snapped [expr {round(($grid_origin + $steps * $grid_step) * $dbu)}]
    if {$snapped < $core_left} {
        set snapped [expr {round(($grid_origin + ($steps + 1) * $grid_step) * $dbu)}]
    }
    $inst setPlacementStatus PLACED
    $inst setOrient R0
    $inst setLocation $snapped $y
    $inst setPlacementStatus FIRM
    puts "macro_grid: [$inst getName] at [expr {double($snapped) / $dbu}] [expr {double($y) / $dbu}] R0"
}
