# Macro origins on the routing grid, run after macro placement
#
# The macro pins sit on M4 at the macro's left edge, each 0.024 um high with
# its lower edge on a multiple of 0.048 um from the macro origin, as the M4
# tracks are. An origin between two of them left lnt_dma with no access
# point on any macro pin. Where the macro placer left them, three of the five
# macros of lnt_meas (mirrored, or at other origins along x) kept some 290
# spacing faults between the wires to their pins and the macro's M4 blockage
# after every router iteration. Turned to R0 and moved onto the grid of
# origins below, which holds x = 65.08 um, where an R0 macro had routed clean,
# all five routed without a fault. Each macro moves left and down to the
# nearest such origin, or right or up at the edge of the core.

set grid_step 0.144
set grid_origin 0.136
set track_step 0.048

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_left [[$block getCoreArea] xMin]
set core_bottom [[$block getCoreArea] yMin]
set track_dbu [expr {round($track_step * $dbu)}]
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
    set snapped_y [expr {($y / $track_dbu) * $track_dbu}]
    if {$snapped_y < $core_bottom} {
        incr snapped_y $track_dbu
    }
    $inst setPlacementStatus PLACED
    $inst setOrient R0
    $inst setLocation $snapped $snapped_y
    $inst setPlacementStatus FIRM
    puts "macro_grid: [$inst getName] at [expr {double($snapped) / $dbu}] [expr {double($snapped_y) / $dbu}] R0"
}
