# gatesyn script for the full-size synthesis of make synth
#
# Words, each NAME=VALUE: top, out (report folder), sdc, threads, defines,
# lists (file lists, one source a line), libs (standard cells first, macros
# last, because the first library sets the units), lefs, dont_use,
# memory_limit (the largest array in bits that is built from flops),
# build_period (optional, the period the netlist is built for), stages
# (optional, a folder for the steps that the equivalence check reads) and
# watch (optional, pin patterns of start points whose worst path is reported
# however much slack it has).

foreach word $argv {
    set pair [split $word =]
    set option([lindex $pair 0]) [join [lrange $pair 1 end] =]
}
foreach name {top out sdc threads lists libs lefs memory_limit} {
    if {![info exists option($name)] || $option($name) eq ""} {
        puts stderr "synth.tcl: $name is not given"
        exit 2
    }
}
foreach name {defines dont_use build_period stages watch} {
    if {![info exists option($name)]} {
        set option($name) ""
    }
}

# Sources of the file lists
proc list_sources {path} {
    set sources {}
    set channel [open $path r]
    foreach line [split [read $channel] "\n"] {
        regsub {//.*$} $line "" line
        set line [string trim $line]
        if {$line ne ""} {
            lappend sources $line
        }
    }
    close $channel
    return $sources
}

set sources {}
foreach path $option(lists) {
    set sources [concat $sources [list_sources $path]]
}

set_thread_count $option(threads)

# Libraries
read_liberty -dont_use $option(dont_use) {*}$option(libs)
read_lef {*}$option(lefs)

# Design
set_memory_limit $option(memory_limit)
set read_words [list -top $option(top)]
foreach define $option(defines) {
    lappend read_words -define $define
}
read_rtl {*}$read_words {*}$sources
read_sdc $option(sdc)

# A build period below the SDC's core period makes gatesyn keep a margin on
# the long arithmetic paths, which its own estimate otherwise meets exactly.
# It drops the SDC exceptions for the build only; the reports below still
# time against the SDC.
set synthesize_words {}
if {$option(build_period) ne ""} {
    lappend synthesize_words -period $option(build_period)
}
if {$option(stages) ne ""} {
    lappend synthesize_words -stages $option(stages)
}
synthesize {*}$synthesize_words

# Results
set out $option(out)
write_netlist $out/$option(top).v
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_check_types > $out/design_rules.txt
report_self_check > $out/self_check.txt

# Timing by capturing clock, within each clock, and at the ports
set clocks {}
foreach clock [all_clocks] {
    lappend clocks [get_name $clock]
}
foreach clock $clocks {
    report_checks -to [get_clocks $clock] -path_count 1 -format end > $out/worst_$clock.txt
    report_checks -from [get_clocks $clock] -to [get_clocks $clock] -path_count 5000 -format end \
        > $out/internal_${clock}_end.txt
    report_checks -from [get_clocks $clock] -to [get_clocks $clock] -path_count 10 \
        > $out/internal_${clock}_paths.txt
}
report_checks -from [all_inputs] -path_count 10 -format end > $out/inputs_end.txt
report_checks -to [all_outputs] -path_count 10 -format end > $out/outputs_end.txt

# Paths between clocks, every endpoint with its worst path, for the crossing
# groups of the summary
foreach from $clocks {
    foreach to $clocks {
        if {$from ne $to} {
            report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 100000 \
                > $out/crossing_${from}_${to}.txt
        }
    }
}

# Watched start points
# A pattern that matches no pin is written with a count of 0 and gets no
# report, and the summary fails on it.
set channel [open $out/watch.txt w]
set index 0
foreach pattern $option(watch) {
    set pins [get_pins -quiet $pattern]
    puts $channel "watch $index [llength $pins] $pattern"
    if {[llength $pins] > 0} {
        report_checks -from $pins -path_count 1 -format end > $out/watch_$index.txt
        report_checks -from $pins -path_count 1 > $out/watch_${index}_path.txt
    }
    incr index
}
close $channel

# Figures for the summary, one name and value a line
set macros [get_cells * -filter is_macro==true]
set channel [open $out/figures.txt w]
puts $channel "clocks $clocks"
puts $channel "cells [llength [get_cells *]]"
puts $channel "registers [llength [all_registers -cells]]"
puts $channel "macros [llength $macros]"
foreach cell $macros {
    set kind [get_property $cell ref_name]
    if {![info exists macro_count($kind)]} {
        set macro_count($kind) 0
        set macro_area($kind) 0.0
    }
    incr macro_count($kind)
    set macro_area($kind) [expr {$macro_area($kind) + [get_property $cell area]}]
}
foreach kind [lsort [array names macro_count]] {
    puts $channel "macro $kind $macro_count($kind) $macro_area($kind)"
}
puts $channel "worst_slack [worst_slack -max]"
puts $channel "total_negative_slack [total_negative_slack -max]"
close $channel
