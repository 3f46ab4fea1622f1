# Reset port delays, added at the clock tree step
#
# The netlist leaves the resets unbuffered, and until the placement has built
# their trees every register behind them looks late. The SDC therefore times
# the data ports alone, and the resets join here with the delays that the
# SDC gives the data ports of their clock.

foreach {port clock share min_delay} {
    rst_core_n clk_core 0.3 50
    rst_smp_n  clk_smp  0.4 500
} {
    set ports [get_ports -quiet $port]
    if {[llength $ports] == 0} {
        continue
    }
    set period [get_property [get_clocks $clock] period]
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports
    set_input_delay -max [expr {$share * $period}] -clock $clock $ports
    set_input_delay -min $min_delay -clock $clock $ports
    puts "reset_delays: $port on $clock, max [expr {$share * $period}], min $min_delay"
}
