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

// The consumers of these interface signals (lnt_disc, lnt_loop, lnt_meas and
// the record formatter) are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_shadow_if.sv" -match "*'ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_latch_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_intg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_sym_if.sv"

// A secondary entry of the wrong length does not refuse a start, it only keeps
// the channel from using a secondary phase, so the start check ignores sec_ok.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_start_if.sv" -match "*'sec_ok'*"

// The correlator reads the samples, carrier indices, chips and push tags of a
// slot record. The code positions and the mode serve the NCO and the code
// memory, and the channel number follows from the engine and the slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_corr_engine.sv" -match "*'in_slot'*"
