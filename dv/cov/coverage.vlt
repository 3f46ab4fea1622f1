`verilator_config
// Coverage counts the RTL only. The testbench is left out of the line points
// so that its loops do not slow the run.
coverage_off -file "*dv/*"
