`verilator_config
// Waivers for verilator -Wall. Every waiver names its files and gives its reason.

// The package holds the register map and sizes of every unit, and units not
// built yet are the only readers of many of them.
lint_off -rule UNUSEDPARAM -file "*rtl/lnt_pkg.sv"

// The blank flag of a sample is read only by the testbench, which watches the
// stream.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_smp_if.sv" -match "*'sample'*"

// lnt_chan_seq is the only reader of discriminator records. It has no use for
// the underrun and lost flags, the PLL prompt and type or Im(P_C).
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_disc_if.sv" -match "*'disc'*"

// Measurement records carry no code word, so lnt_meas never reads the latched
// code_freq.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_latch_if.sv" -match "*'rd_data'*"

// lnt_loop takes the mode from the channel's state row, written at the start,
// and has no use for the first flag of a loop request.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_loop_req_if.sv" -match "*'req'*"

// A secondary entry of the wrong length does not refuse a start, it only keeps
// the channel from using a secondary phase, so the start check ignores sec_ok.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_start_if.sv" -match "*'sec_ok'*"

// The correlator reads the samples, carrier indices, chips and push tags of a
// slot record. The code positions and the mode serve the NCO and the code
// memory, and the channel number follows from the engine and the slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_corr_engine.sv" -match "*'in_slot'*"

// The register slave cell gives each window its access strobe, its refusal and
// the check of the request's form, and a window that has no use for one of them
// leaves that signal unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_*_regs.sv" -match "*'access'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_*_regs.sv" -match "*'error'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_*_regs.sv" -match "*'request_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnt_smp_in.sv" -match "*'request_ok'*"
