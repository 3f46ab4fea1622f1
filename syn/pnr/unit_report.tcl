# Figures of a routed unit for the layout summary, run after the final report
#
# One line a figure in REPORTS_DIR/6_unit.rpt: the worst setup and hold slack
# of each clock at each corner (ps), the directions between clocks whose paths
# were reported and the routed state of the signal nets. A clock with no timed
# path writes "none", which the summary refuses.

set unit_report [open $::env(REPORTS_DIR)/6_unit.rpt w]

# Slack by corner and capturing clock
foreach corner $::env(CORNERS) {
    foreach clock [all_clocks] {
        set clock_name [get_name $clock]
        foreach {check delay} {setup max hold min} {
            set ends [find_timing_paths -path_delay $delay -corner $corner \
                -to $clock -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
            set worst none
            foreach end $ends {
                set slack [get_property $end slack]
                if {$worst eq "none" || $slack < $worst} {
                    set worst $slack
                }
            }
            puts $unit_report "slack $corner $clock_name $check $worst"
        }
    }
}

# Paths between clocks at the slow corner
# Every endpoint gets its worst path in a report of its own, which the summary
# sorts into the crossing groups of syn/crossings.py. The line in the unit
# report says that the direction was reported.
set clock_names {}
foreach clock [all_clocks] {
    lappend clock_names [get_name $clock]
}
foreach launch $clock_names {
    foreach capture $clock_names {
        if {$launch eq $capture} {
            continue
        }
        report_checks -path_delay max -corner $::env(CORNER) \
            -from [get_clocks $launch] -to [get_clocks $capture] \
            -group_path_count 100000 -endpoint_path_count 1 -format full -digits 3 \
            > $::env(REPORTS_DIR)/6_crossing_${launch}_${capture}.rpt
        puts $unit_report "crossings $::env(CORNER) $launch $capture"
    }
}

# Routed state of the signal nets
# A net with two or more pins needs wires, and one without any is unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
        continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
        incr unrouted_nets
    }
}
puts $unit_report "nets $signal_nets unrouted $unrouted_nets"
puts $unit_report "wiring_faults [check_wiring]"

close $unit_report
