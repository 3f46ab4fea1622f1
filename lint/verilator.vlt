`verilator_config
// Waivers for verilator -Wall. Every waiver names its files and gives its reason.

// The package holds the register map and sizes of every unit, and units not
// built yet are the only readers of many of them.
lint_off -rule UNUSEDPARAM -file "*rtl/lnt_pkg.sv"

// The slot scheduler and the units that read the channel configuration are
// not built yet, so nothing in the RTL reads these interface signals
// yet. The testbench watches the sample stream, so the simulation build reads it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_smp_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_cfg_if.sv"
