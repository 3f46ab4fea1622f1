# Lenticular-GNSS

Lenticular-GNSS is a 24-channel BDS-3 B1 tracking baseband in SystemVerilog. It
tracks the B1I SCBOC(14,2) and B1C pilot BOC(1,1) components of each satellite
jointly, from one 40 Msps complex zero-IF sample stream, with a 400 MHz core
clock on ASAP7. The full design is specified in `doc/interface.rst` and
explained in `doc/architecture.rst`. This repository holds it as it is built,
and the README says which parts exist and run today.

```
           clk_smp domain        |                  clk_core domain (400 MHz)
                                 |
 smp_i/q --> capture --> async FIFO --> conversion, DC removal --> sample stream --> lnt_nco (slot scheduler,
 meas_epoch --> sync ----^   |   |      blanking, histogram                          3 lanes) --> lnt_code_mem
 time_mark <-- compare <-----+---|---- time-mark CDC                                    --> lnt_corr (3 x 9
                                 |                                                      correlators) --> lnt_dump
                 lnt_smp_in      |                                                          |
                                 |   lnt_acq (search)   lnt_disc --> lnt_loop --> NCO shadows
                                 |                      lnt_chan_seq   lnt_meas --> lnt_dma --> m_axi (AXI4)
                                 |
 s_axil (AXI4-Lite) --> lnt_regs: decode, global registers, counters, IRQ, channel configuration
                        --> register bus to every unit window                               irq -->
```

## What exists and runs

Every unit of the plan is built and runs at the top level.

| part | state |
|---|---|
| `lnt_smp_in` | built and tested at the top level: async FIFO with the reset flush handshake, 2 to 8-bit two's-complement and sign-magnitude conversion, DC-offset removal, pulse blanking with hold, magnitude histogram, sample index, measurement-epoch flag, time mark. The write pointer and the time-mark toggle cross to the core two flops behind the link state, so a sample reset stops delivery before its cleared pointer or toggle is seen |
| `lnt_regs` | built and tested at the top level: AXI4-Lite slave with a response register per channel (a read runs while a code-SRAM write waits for the port, whose end the code memory signals), register bus to the unit windows, global registers, every interrupt source, loss counters, per-channel configuration with the refused values of the specification. Every unit window answers through one register-slave cell (`lnt_reg_slave`), which decodes the window, applies the shared refusals and answers one cycle after the request, or later for an access the unit holds (code-SRAM reads until their data is back, NCO GO and live reads until the start checks or the context read are done) |
| `lnt_nco` | built and tested at the top level: slot scheduler (10-cycle round, 3 engines of 8 slots), carrier and code NCOs with dither and noise PRBS, contexts in two flop arrays per lane, shadow registers applied at the dump, slews, host and handoff starts, stop and restart with generations, a live snapshot per channel (taken by a read of NCO_B1C_PHASE and kept in a RAM of 120 words of 64 bits until the channel's next one), epoch latch banks that refuse and report an epoch while busy, the NCO words and delay residual of each integration, written at its close into a words array per lane (16 rows of slot and integration parity, in flops) that `lnt_dump` reads, so that only a parity bit rides the slot stream, and a phase correction of the carrier table index that moves the dithered mean of a parked carrier onto its phase |
| `lnt_code_mem` | built, tested at the top level and by its own unit testbench: code and secondary SRAMs, code tables, 72 prefetch buffers, SRAM port arbitration with a bounded host wait, acquisition and secondary chip ports |
| `lnt_corr` | built and tested at the top level: three engines of nine complex correlators, 32-entry carrier table chosen for its two-step dither (indexed with the NCO's phase correction), partial-sum FIFOs |
| `lnt_dump` | built and tested at the top level: secondary-code wipe-off, integration of N epochs on the NCO's last flag, FLL cross and dot sums over early, prompt and late, B1I and B1C data symbols, dump queue with its fork to the discriminators and the dump records, and the NCO words of each integration read at its close |
| `lnt_disc` | built, tested by the loop-path and FLL testbenches and at the top level: one pipelined CORDIC with each iteration over two stages, every discriminator of the specification including the one-epoch FLL, C/N0 and lock metrics (the subcarrier metric against the PLL prompt's signal power), a record issued every 16 cycles and 100 cycles through; an integration of a channel that still has a record in lnt_disc or lnt_chan_seq waits at the head of the dump queue, so a channel's integrations are handled one at a time |
| `lnt_chan_seq` | built, tested by its own unit testbench, the loop-path testbench and at the top level: every state (HANDOFF, PULL_IN with its frequency-pull phase, PLL_LOCK, SC_ENABLE, AMBIGUITY, COHERENT, FALLBACK, REACQ), B1I NH bit sync, pilot polarity, commands, events, acquisition requests and the handoff arithmetic; a detection that waits for its handoff is kept while the channel is in manual operation and handed off after AUTO |
| `lnt_loop` | built, tested by the loop-path testbench (words bit-exact to the integer reference in all modes) and at the top level: microcoded FLL-aided PLL, DLL, subcarrier branch, FREQ, PULLIN, LOCK and COHERENT profiles, rounds of pull-in code correction, the word formation of the five modes, 47 to 50 cycles per update |
| `lnt_meas` | built and tested at the top level: latch-bank copy, combined delay, measurement records, epoch overruns |
| `lnt_dma` | built and tested at the top level: record formatter, 1,024-word record FIFO with its peak-level register, measurement and symbol rings, AXI4 write bursts, write errors, full rings |
| `lnt_acq` | built, tested by its own unit testbench against a bit-exact model, and wired at the top level: mixer, 5:1 decimation and 4-bit snapshot, 512 parallel hypotheses, coherent and non-coherent sums, the four-entry peak list and ratio test, request queue, host results, sequencer requests with confirmation and the carried code phase |
| `lnt_top` | final flat ports, every unit connected |

Features of the finished block, as specified: 24 channels over three engines of
nine complex correlators (B1I E, P, L, B1C pilot P, E, L, BOC(6,1) P, B1C data P
and noise), five run-time modes per channel (legacy B1I as BPSK(2), BPSK-like
B1I, B1C pilot, B1C data plus pilot, joint coherent B1I/B1C), coherent
integration of 1 to 20 code periods, E-L spacing in 1/16-chip steps, FLL, PLL,
DLL and subcarrier loops, a combined delay in subcarrier chips, a shared
acquisition engine, and DMA of measurement, symbol and dump records to rings in
system memory.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, with `rtl/lnt.f` (synthesizable list) and `rtl/chk/` (bound assertion checkers, `rtl/chk/lnt_chk.f`) |
| `include/lnt_regs.h` | register header for software, used by the testbench |
| `dv/model/` | C++ transaction-level model: seeded codes, composite B1 synthesizer, front-end quantizer, sample-path model, the bit-exact integer model of the correlator path, the loop models (correlator outputs, discriminator reference, integer and floating-point loops), the sequencer reference, the acquisition model and the record formatter |
| `dv/tb/` | top-level testbench (thin SystemVerilog driver, C++ test sequencing over DPI-C, AXI4 memory model with stalls and error responses), test list `dv/tb/tests.txt` |
| `dv/unit/` | unit testbenches: `code_mem`, `seq` (the sequencer alone), `handoff` (the handoff arithmetic and start path), `fll` (the FLL sums and the one-epoch discriminator), `acq` (the acquisition engine), `loop`, `pullin`, `target3`, `target4`, `loopends` (the loop path in closed loop with model correlator outputs; `loopends` also holds the coefficient computation of the bandwidth range ends), `carrier` (the carrier table study) and `reacq` (the study of mode 1 reacquisition handoffs) |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its draw, run and proof scripts |
| `dv/formal/` | the formal harness of the slot scheduler's exactly-once delivery |
| `dv/cov/` | the coverage settings, the report script, the list of uncovered lines and branches with their reasons, and the covergroup bins |
| `syn/` | synthesis constraints and settings, the macro view of the RAM wrappers, simulation models of the macros and the check of the macro view; `syn/pnr/` the layout settings (one `config.mk` and an SDC template for every unit) and the report summary; `syn/gate/` the testbench of the synthesized netlist |
| `doc/` | specification, architecture, unit documents, design review table, test plan |
| `lint/` | lint waivers, each with its reason |
| `tools/` | the command lines of the team's simulator and synthesis tools, their versions, and which tool runs each step |

## Running

The test command, which CI runs through `.ci/run`:

```
make -k mutants test lint elab formal FORMAL_PROOFS="nco_once:writes nco_once:delivery"
```

The formal goal there runs both proofs of the slot scheduler, the start write
and the delivery, which `make formal` also runs by default.

Every target runs on all cores (`JOBS`, by default `nproc`) unless `-j` is
given, and one call runs the jobs of all its goals in one graph, in goal order,
so the mutant rows start early beside the tests. Each simulator run takes one
thread (`SIM_THREADS`, by default 1), because more threads did not make a
top-level run faster.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the synthesizable build (flop and macro views of the RAMs) and on the simulation build |
| `test` | the C++ model self-tests, every test in `dv/tb/tests.txt` and every unit testbench, with assertions on, on fixed seeds. Tests and benches run in both simulators, except those marked `one` in the list and `acq_unit`, which run in one simulator only, because each takes Verilator several minutes |
| `elab` | synthesis lint of `lnt_top`: no latch, combinational loop, undriven or multiply driven net |
| `mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run in the simulator against its test. A row counts only if that test passed on the unchanged RTL in the same call. A build error and a time-out are reported apart and are no kill |
| `test-full` | every test and bench of `test`, each in both simulators |
| `test-long` | the tests marked `long` in `dv/tb/tests.txt`, in the simulator: the closed-loop runs to lock and the top-level acquisition runs, tens of millions of core cycles each, outside CI |
| `test-long-full` | the same in both simulators (Verilator takes about two and a half times as long) |
| `full-load` | targets 1 and 2 of the requirements: full_load in both simulators, outside CI (about 11 million core cycles); its shorter run full_load_ci is in `make test` |
| `coverage` | Verilator line, branch and covergroup coverage of the RTL over the tests of `make test` and the unit benches, with a report per unit; outside CI |
| `formal` | the SymbiYosys proofs in `dv/formal` |
| `target3`, `target4` | targets 3 and 4 of the requirements on the loop-path testbench, outside CI |
| `target4-model` | target 4 in the floating-point loop model with the lock sequence of `doc/lock_sequence.rst`: 200 trials in mode 5 and the same trials in modes 1 to 4, every miss and AMBIGUITY decision printed, outside CI |
| `loop-ends` | the loop coefficients at the ends of the bandwidth ranges and their drift over 20 minutes, then each loop at both ends of its range on the loop-path testbench, outside CI |
| `carrier-study` | the carrier table's parked bias and the 0 Hz rows of target 3 through the bit-exact correlators, outside CI |
| `reacq-study` | mode 1 reacquisition handoffs through the acquisition model: the acq_reacq handoff at seed 1 rebuilt from the test's stimulus, and 40 trials of the same search window, outside CI (about a minute of CPU) |
| `synth` | full-size synthesis of `lnt_top` for ASAP7 at the slow corner, 400 MHz core and 40 MHz sample clocks, with the RAM wrappers mapped to the fakeram7 and fakeregfile macros; summary in `build/synth/summary.txt` (commands in `tools/`); fails when the core clock is worse than the figures stated below, held in `syn/syn.mk` |
| `ram-views` | the macro view of the RAM wrappers against their flop model, in both simulators |
| `pnr` | layout unit by unit, because `lnt_top` is far past the 40,000 cells a layout may take whole: `lnt_smp_in`, `lnt_meas`, `lnt_regs`, `lnt_dma` and `lnt_loop`, each synthesized alone and laid out under the stock OpenROAD-flow-scripts flow for ASAP7 from `syn/pnr/config.mk` and an SDC made from `syn/pnr/unit.sdc.in`, timed at the WC and BC corners, then each routed netlist checked equivalent to its RTL; summary in `build/pnr/summary.txt` |
| `gate-sim` | the netlist of `make synth` in the simulator with the kit's cell models, from unknown state: every control output known out of reset, then a short AXI4-Lite test (ID, VERSION, SCRATCH); the same testbench runs on the RTL first |

`make sim-one TEST=axil SEED=3` runs one test in the simulator. Known failing
tests are listed with their reasons in `dv/known_issues.txt`; they still run
and are reported as known issues without failing `make test`.

## Measured results

Each figure names the commit it was measured on. Commits 7b7c712 and 7a629fd
hold the same RTL and testbench; only documents and the stated synthesis
figures in `syn/syn.mk` differ between them. Every test of `make test-long`
last ran to its end on commit 7b7c712, in the simulator at seed 1, and the
rows name the tests that ran again on 7a629fd.

| result | make target |
|---|---|
| 9 model self-tests, 49 top-level tests (36 of them in the simulator only) and 7 unit testbenches (acq_unit in Verilator only). In the clean-clone CI run of commit 7a629fd below: 81 passed, 3 known (pullin_unit in both simulators and the model test test_doppler_ramp) and 0 failed | `make test` |
| CI: a clean-clone run of `.ci/run` of commit 7a629fd, with HOME empty, on the 8-core machine with nothing else running, took 1,703 s (28.4 minutes) and passed: lint, elaboration, both formal proofs (65 s and 21 s), make test 81 passed and 3 known, mutants 36 of 36 (M010, M020 and M031 proved). On commit 7b7c712 a run made at a load average of about 24 failed only on acq_load's 600 s limit (acq_load alone passed in 311 s). A clean-clone run of commit c8fa32a held to two cores of the same machine (HOME empty, nothing else running) passed in 4,489 s (74.8 minutes), against the limit of 100 minutes: make test 81 passed and 3 known, mutants 37 of 37 (M010, M020 and M031 proved), both proofs (25 s and 15 s). The landing differs from c8fa32a in documents only | `.ci/run` |
| the 27 long tests, in the simulator on commit 7b7c712 at seed 1 (2 hours 35 minutes on the 8-core machine, shared with synthesis, layout and CI): 26 passed and late_update failed as listed. Core cycles in millions: acq_reacq_all 117.0, acq_reacq_all_queue 109.3, joint_fallback 92.5, acq_reacq 84.9, joint_b1i_loss 64.9, joint_bpsk_bit_sync 60.4, joint_b1i_legacy 58.8, zero_doppler_loop 54.7, joint_coherent 44.5, acq_acquire_lock 43.1, loop_stall 36.5, joint_b1c_data_wrap 36.4, loop_b1c_lock 35.3, joint_bpsk_like 28.9, joint_coherent_ci 24.5, b1i_doppler_ends 24.3, joint_doppler_ends 24.3, acq_time 15.0, b1c_symbol_stop 14.9, full_load 11.3, acq_edge_bins 8.6, corr_smp_formats 7.9, joint_doppler_ends_coherent 6.9, psum_loss 6.8, spacing_track 5.2, late_update 4.8, code_write_live 3.1. Eight of them passed again on 7a629fd on the same cycles (zero_doppler_loop, joint_coherent, joint_coherent_ci, b1i_doppler_ends, joint_doppler_ends, acq_time, full_load, joint_doppler_ends_coherent) | `make test-long` |
| targets 1 and 2: full_load runs 24 joint-mode channels in closed loop, beside a 201-bin B1C search, with the AXI4 write channels stalled for random spans of 1 to 800 cycles. The channels are all in a subcarrier state (SC_ENABLE or later) before the measured 20.25 ms window and all in COHERENT by its end. Every loss and overflow counter reads 0, LATE_UPDATE too, and 648 dump, 624 measurement and 24 B1I symbol records match the model bit for bit. The record FIFO peaked at 260 of its 1,024 words in the window (DMA_FIFO_PEAK), the peak of this stimulus, not the worst burst of review case R20 (commit 7a629fd) | `make full-load`, `make test-long` |
| the same at CI length: full_load_ci measures a 2.25 ms window with all 24 channels in SC_ENABLE or AMBIGUITY, every counter 0 and every record bit-exact; recfifo_peak checks the peak register (492 words with both write channels held, held through the drain, 0 after a write on an empty FIFO; the CI run of commit 7a629fd) | `make test` |
| joint mode from a host start to COHERENT with the combined delay checked against the signal, in CI: joint_coherent_fast (2 Hz, 0.005 tick and both carrier phases 0.05 cycle off, a 3-epoch pull-in, the shortest dwells) reaches its end 13.1 epochs after the start, with 8 records in COHERENT within 0.0117 T_s of the signal's code delay (5.7 million core cycles). On the reference channel of the model, with each handoff error drawn up to twice the test's, 1,000 of 1,000 random starts reach COHERENT (median epoch 6) and the end within 18 epochs. Both in the CI run of commit 7a629fd | `make test`, model test test_joint_start |
| the same from larger errors, on commit 7a629fd: joint_coherent_ci (10 Hz, 0.02 tick, 20-epoch pull-in) 7 records in COHERENT within 0.0243 T_s of the signal; joint_coherent (40 Hz, 0.1 tick) 10 records within 0.0890 T_s; zero_doppler_loop (review case S1, 0 Hz apparent B1C Doppler) a mean combined-delay error of -0.0050 T_s over the last 50 epochs, worst 0.0147 T_s (limit T_s/32) | `make test-long` |
| fallback on a loss of B1I power: on the loop bench SC_LOCKED clears 3 epochs after a 35 dB drop of B1I power, FALLBACK follows with SC_LOSS and without a code or carrier loss (commit 7a629fd), and the retry reaches COHERENT once the power is back. At the top level joint_b1i_loss does the same with the drop checked in the dump records, and joint_fallback drops the B1I power three times: FALLBACK with SC_LOSS, a retry that times out, a retry back to COHERENT, and no retry past RETRY_LIMIT.SC | `make test` (loop_unit), `make test-long` |
| counters and requests: 24 losses of lock under loop load count no STALE_DROP, and clearing CTRL.TRACK_EN with four requests queued and 20 pending returns every channel to IDLE with none left (loss_track_off); all 24 channels lose their signal together and are reacquired through the queue in turn, each handed off once (acq_reacq_all_queue, review case R15, beside acq_reacq_all); a second handoff after an outage locks as a first one does (acq_reacq, and loop_unit checks that a mode 1 run after a loss repeats a first run bit for bit) | `make test`, `make test-long` |
| one B1C pilot channel to PLL lock with every record bit-exact: loop_b1c_lock_ci from 3 Hz off | `make test` |
| the partial-sum loss path: psum_loss holds lnt_dump's outputs from the testbench, integrations are dropped at the full dump queue and partial sums lost in LOST records, all counted and matched to the model; it kills mutant M015 at core cycle 7,582,830 (commit 7a629fd). No loss can come before the first 10-epoch B1C data symbol completes | `make test-long`, `make mutants` |
| target 4 (at least 95% of 200 trials in coherent lock within 400 epochs from 500 Hz and half a tick at 40 dB-Hz), on the RTL's present lock sequence, commit 7a629fd: mode 3 173 of 200 (86.5%), mode 5 66 of 200 (33.0%, median 291 and 95th percentile 391 epochs of those that reach it); the floating-point model 175 and 64. 41 of 50 in pullin_unit (mode 3, the CI run of 7a629fd) | `make target4`, `make test` (pullin_unit) |
| target 4 in the floating-point model with the redesigned lock sequence of `doc/lock_sequence.rst` (the RTL does not follow it yet), commit 7a629fd: mode 5 200 of 200 reach COHERENT within 400 epochs (median 254, 95th percentile 285), all 200 AMBIGUITY decisions on the right chip; PLL lock in modes 1 and 2 200 of 200, in modes 3 and 4 199 of 200. Weak-signal profiles are chosen from a C/N0 estimate formed early in PULL_IN (no 40 dB-Hz trial took them): at 30 dB-Hz in mode 5, 50 of 50 trials from a 5 Hz handoff and 46 of 50 from 10 Hz reach COHERENT and hold the right chip 3,000 epochs. The model test of every lock-sequence review finding, L1 to L5, passes | `make target4-model`, `make test` (model test_lock_model) |
| target 3 (range jitter within 10% of the floating-point model), commit 7a629fd: RTL to model RMS ratio 0.997 to 1.017 at 40 and 50 dB-Hz for 1, 5 and 20 ms and at 30 dB-Hz for 5 and 20 ms; the right subcarrier chip in 10,000 of 10,000 epochs at 45 dB-Hz (target 99.9%). The 30 dB-Hz and 1 ms row leaves COHERENT on target 3's setting, as listed. At 30 dB-Hz and 1 ms on the weak-signal setting of row 12 of the loop-end bench: ratio 0.992 in the full run and 1.033 with the row run alone at seed 1, right chip in 3,000 of 3,000 epochs (7a629fd); 0.91 to 1.03 run alone at seeds 1 to 12 on the RTL of commit 3b5c75f | `make target3`, `make loop-ends` (row 12) |
| loop bandwidths at the ends of their ranges, one loop at a time in a mode 5 channel at 40 dB-Hz, at 1 and 20 ms, against the floating-point loops on the same noise, commit 7a629fd: 7 of 12 rows hold COHERENT within 10% of the model (PLL 1 Hz at both lengths, PLL 40 Hz at 1 ms, DLL 0.05 Hz at 20 ms, DLL 5 Hz at both, FLL 1 Hz at 1 ms); 5 miss (listed). Every coefficient at the range ends keeps its 24-bit mantissa, and over 20 minutes of noise-free loop the register arithmetic drifts from exact arithmetic by under 1% of each loop's jitter at 50 dB-Hz | `make loop-ends` |
| target 3 at 0 Hz apparent B1C Doppler through the bit-exact correlators, with the phase-corrected carrier index: RMS ratio 1.054, 1.044 and 1.017 at 40 dB-Hz and 1, 5 and 20 ms, and 1.054, 1.053 and 1.035 at 50 dB-Hz (target 1.10); parked-carrier bias at most 0.0006 cycle over 384 phases (0.0019 without the correction), correlation loss 0.39 dB. The 20 ms rows run on target 3's coherent profile (10 Hz PLL). Commit a41d29e, and 546a1e7 for the 50 dB-Hz rows at 5 and 20 ms; the study and the model have not changed since | `make carrier-study` |
| ranges at their ends: legacy B1I at plus and minus 49.9 kHz moving outward at 300 Hz/s for 60 epochs, the last records within a bound of 12.0 Hz derived from the pull-in loop's word noise (b1i_doppler_ends on commit 7a629fd: -3.42 and 1.82 Hz at seed 1, -2.31 and 2.32 Hz at seed 2, 24.3 million core cycles); searches at the edge bins of a plus or minus 50 kHz grid (acq_edge_bins); tracking at both ends of both E-L spacing ranges (spacing_track, R14); samples of 2 to 8 bits in both formats (corr_smp_formats); every mode against every integration length it takes before the pilot is confirmed (lengths_all_modes) | `make test-long`, `make test` |
| joint mode at both ends of the Doppler range: two mode 5 channels at +49.9 kHz and -49.9 kHz apparent B1C Doppler (B1I at 49.45 kHz) moving outward at 300 Hz/s, commit 7a629fd, seeds 1 and 2. joint_doppler_ends_coherent starts them from joint_coherent_fast's small errors and takes both through PULL_IN, PLL_LOCK, SC_ENABLE and AMBIGUITY to COHERENT, and holds it 10 epochs: every dump and measurement record bit-exact, the combined delay within 0.0097 T_s of the signal's code delay, the carrier within 2.09 Hz of a noise-free run of the loop equations, every loss counter, LATE_UPDATE and STALE_DROP 0 (6.93 and 6.52 million core cycles). joint_doppler_ends starts them 40 Hz and 0.1 tick off and tracks 60 epochs in PULL_IN, every record bit-exact, the last records within the derived 12.1 Hz bound (-2.30 and 1.61 Hz at seed 1, -3.56 and 4.49 Hz at seed 2; 24.3 million core cycles) | `make test-long` |
| error paths and races: FIFO_OVERFLOW with its status, interrupt, record flag and recovery (fifo_overflow); counter clears and write-one-to-clear swept over the round (counter_race); CHIP_UNDERRUN on the code memory's own bench; code words written beside running replicas (code_write_live); a B1C data symbol that ends between the last dump and a stop (b1c_symbol_stop) | `make test`, `make test-long` |
| acquisition: every result of acq_unit bit-exact to the model and within 0.3 tick and 250 Hz of the truth. acq_time on commit 7a629fd measures 256,128 core cycles per B1I bin and 2,560,408 per B1C bin after a capture of 1,638,391, so a plus or minus 50 kHz search of 201 bins takes 0.133 s for B1I and 1.29 s for B1C at 400 MHz. At the top level host searches (acq_host), a search beside 24 joint channels (acq_load), the bin times (acq_time) and search, handoff and lock from ACQUIRE (acq_acquire_lock) | `make test`, `make test-long` |
| boundary: every register against the specification's tables (regs_map), the ten live NCO values of three channels each from one sample whatever other channel's snapshot comes between (nco_snapshot_channels), a detection that waits for TRACK_EN not handed off while its channel is in manual operation and handed off after AUTO (manual_waiting_handoff, 4.3 million core cycles), every interrupt source (irq_sources), rings that wrap and split, with THRESH reached exactly with and without a wrap and not reached on a ring that has wrapped (dma_rings), both resets with channels tracking (reset_smp_tracking, reset_core_tracking), the worst host code-SRAM access 24 cycles against the 64-cycle limit (host_wait, commit 7a629fd) | `make test` |
| formal: the slot scheduler's start write proved without a depth bound by PDR, and its delivery (once per channel per sample, the start sample, the record generation) by k-induction with six strengthening invariants, each asserted; both in CI (65 s and 21 s in the CI run of commit 7a629fd) | `make formal` |
| 37 mutant rows, all in CI: three drawn for every unit, and M038, added by hand for a fault in the ring threshold's wrapped compare that passed every test until dma_rings checked a wrapped ring under THRESH (killed at core cycle 1,035,228 of dma_rings, commit d2058d5). M020 and M031 proved equivalent with the Yosys equivalence passes and M010 by k-induction in its own harness (commit 7a629fd), so no row is waived without a proof. A top-level test ends at its 30th error, and M036 is killed at core cycle 171,802 of dma_rings (the CI run of commit 7a629fd) | `make mutants`, `make mutants-prove` |
| line and branch coverage per unit, on commit 7a629fd over every run of make test and the unit benches (56 runs; 55 passed and pullin_unit fails as listed): every unit at 97.3% to 100% of lines and branches with the excluded points left out (lnt_smp_in 100/98.8, lnt_regs 98.2/97.3, lnt_nco 99.3/99.6, lnt_code_mem 100/97.3, lnt_corr 100/100, lnt_dump 100/99.2, lnt_disc 99.5/100, lnt_loop 99.8/97.9, lnt_chan_seq 99.1/98.4, lnt_meas 100/100, lnt_dma 100/100, lnt_acq 100/98.6); every unhit line and branch (256) has a reason in `dv/cov/exclusions.txt`. 124 of 152 cover points hit, 26 unhit with a reason and 2 without one (listed below), so the target fails | `make coverage` |
| full-size synthesis at the ASAP7 slow corner, commit 7b7c712 (the same netlist at 2 and 4 threads): 905,212 cells (224,243 registers, 38 fakeram7_2048x39, 65 fakeregfile_128x64), 278,562 um2 (standard cells 133,229 um2); clk_core meets 400 MHz at ideal clocks with 78.5 ps to spare (no failing endpoint, 2 endpoints under the 100 ps margin, listed below), and the layout estimate meets the 2,300 ps build period with 69.2 ps to spare; clk_smp meets with 2,320 ps to spare; every clock-crossing group of lnt_smp_in is under its bound of one core period, 2,500 ps (worst FIFO words 260.0 ps, link state 166.4, write pointer 150.0, fired toggle 144.6); the NCO lanes' read-known flag has 1,235.9 ps of slack; the summary counts no array of over 4,096 bits in flops (it does not see the partial-sum FIFOs, listed below); built for 2,300 ps and timed against the 2,500 ps SDC. `make synth` fails on a run whose worst core slack, failing endpoint count or layout estimate is worse than these | `make synth` |
| layout of five units of commit 7b7c712 at 400 MHz and 40 MHz: every net routed, 0 DRC violations, no negative setup or hold slack at WC or BC, each routed netlist proved equivalent to its RTL; worst clk_core setup WC 16.3 ps (lnt_meas, listed below; the other units 267.4 ps or more), hold BC 1.1 ps (lnt_dma), clk_smp setup WC 2,328.5 ps (lnt_smp_in). After route at WC the ten clock-crossing groups of lnt_smp_in are under their bound of 2,500 ps (worst FIFO words 270.4 ps, read pointer 157.5, link state 152.8, write pointer 147.1, fired toggle 136.7) | `make pnr` |
| the synthesized lnt_top of commit 7b7c712 from unknown state: every control output known out of reset, and the AXI4-Lite test passes | `make gate-sim` |
| synthesis lint of `lnt_top`: 0 errors, 0 warnings; lint clean on both RAM views, every waiver with a reason (the CI run of commit 7a629fd); the macro view of the RAM wrappers matches the flop model in both simulators (commit 7a629fd) | `make elab`, `make lint`, `make ram-views` |

## Known issues

| issue | reason |
|---|---|
| Target 4 is not met on the RTL: 86.5% in mode 3 and 33.0% in mode 5 against 95% (`make target4`, `pullin_unit` and `target4_unit` in `dv/known_issues.txt`) | the RTL runs the first lock sequence, in which the PLL re-locks on P_C at PLL_LOCK, SC_LOCKED needs about 50 epochs and the code error left by pull-in is above T_s/4 for AMBIGUITY. The redesigned sequence reaches 200 of 200 in the floating-point model (`doc/lock_sequence.rst`); lnt_chan_seq, lnt_disc, lnt_loop and lnt_nco do not follow it yet |
| target4_unit reports 482 errors beyond its two target misses, on commits 7a629fd and 0e51460 alike: in mode 5 trials 117 and 149 the bench's sequencer reference expects FALLBACK where the RTL goes to AMBIGUITY (`make target4`) | in both trials the dump that completes the SC_LOCKED hold of SEQ_DWELL_SC epochs also reaches SEQ_DWELL_SC + SEQ_LOSS_COUNT epochs in SC_ENABLE. The specification's state table (SC_ENABLE) counts such a hold as within the limit, as the RTL does, and the reference in `dv/model/lnt_seq_model.cpp` lets the fallback win. The floating-point model's target 4 count may carry the same fault (trial 117 reaches COHERENT in the RTL and not in the model). The test is listed by name, so the errors did not show; the reference is not corrected yet |
| Target 3 is not measured on its own setting at 30 dB-Hz and 1 ms | on target 3's setting the 1 ms lock metrics stay under their thresholds for over SEQ_LOSS_COUNT epochs and the channel goes to REACQ, in the RTL and the model alike. The weak-signal setting of `make loop-ends` row 12 (lock filter SHIFT 8, SEQ_DWELL_SC 1,500, a 10 Hz second-order PLL, 0.1 Hz DLL and 2 Hz subcarrier branch in COHERENT) holds the row at a ratio of 1.033 (run alone at seed 1 on commit 7a629fd) on the right chip in 3,000 of 3,000 epochs; its long SC_ENABLE dwell lets the 1 Hz DLL settle the rate that pull-in leaves, because the RTL keeps the DLL closed before COHERENT |
| Five of the twelve loop-end rows are missed on commit 7a629fd (`make loop-ends`, `loopends_unit`): a 40 Hz PLL at 20 ms, the second-order FLL on e_f at 20 ms at 1 and 20 Hz, and a 20 Hz FLL at 1 ms lose lock, in the RTL and the floating-point model alike; a 0.05 Hz DLL at 1 ms holds COHERENT with 1.206 of the model's code jitter | a 40 Hz PLL at 20 ms has B T = 0.8, past the stability of the discrete loop. e_f is formed over half-epochs whatever N is, so its noise moves the carrier word more than a 10 Hz PLL holds, and at 20 ms e_fl is not formed. The loop reference rounds the carrier aiding and the DLL word apart, the floating-point model rounds their sum; the bench's code error of about 0.02 tick was not traced further |
| A switch from a third-order LOCK profile to a 1 Hz PLL in the COHERENT profile loses lock within 300 epochs at 40 dB-Hz, in the RTL and the model alike (commit 5a31730) | the frequency-rate state keeps the noise of the wide loop; the loop-end rows lock on a second-order PLL for that reason |
| Two core-clock endpoints have under the 100 ps of slack held against the variation between runs of changed logic: the ambiguity sum of lnt_chan_seq_pipe, s2_ambig_base_q into s3_ambig_q (78.5 ps), and the last stage of lnt_meas_delay, adjust_3 into whole_4 (99.9 ps) (`make synth`) | both showed up in the synthesis of commit 7b7c712, after the deeper paths had their register stages and restructuring; the first had 119.4 ps in the synthesis of an earlier merge of the same changes, the second 495.8 ps with its own change alone on commit c43dac9. They were not restructured, because the long tests were already running on this RTL and lnt_chan_seq is on the loop path |
| The slack of a path can move by about 200 ps between runs of synthesis when logic elsewhere changes | two runs of one tree give the same netlist, but the record update of lnt_chan_seq_ctrl, from the pipeline's channel select, unchanged between the runs, gave 195.1 ps on commit c43dac9, -22.7 ps with only the sample conditioner's change added to it and 162.9 ps with only the FLL discriminator's, about 220 ps apart. Every path is therefore held to 100 ps of slack, and `make synth` fails on a run whose core clock is worse than the figures stated here (`SYNTH_STATED_*` in `syn/syn.mk`) |
| After route, lnt_meas meets the core clock at WC by 16.3 ps on commit 7b7c712, where the layout of commit c43dac9 left every unit 235.6 ps or more (`make pnr`) | the path runs from the input port of the NCO latch's read data through the stage 1 phase subtraction into sub_delay_1, under the unit constraint's input delay of 30% of the period. The change to lnt_meas between the two commits is in stage 4 of lnt_meas_delay only; the path was not restructured, for lack of time |
| SEQ_SC_LOCK_THR cannot hold a channel out of subcarrier lock | the metric Jbar / (Pbar - Nbar) is about 1.17 with B1I as strong as B1C and saturates at 32767, which meets the largest threshold. joint_fallback therefore loses the subcarrier by B1I power drops. A metric in 1/16384 units would leave room above it |
| late_update fails: channel 0 ends 59.55 Hz off after its 40 Hz handoff (commits 7b7c712 and c43dac9, `make test-long`), against a limit of 92% of 40 Hz. LATE_UPDATE reads 2 as expected, and the one-record-per-channel assertions of lnt_disc and lnt_chan_seq pass | the pull-in PLL slips half a cycle. On commit 56e9c66 its error ran to -0.237 cycle at epoch 10344, against the range of plus or minus 0.25 cycle of the two-quadrant discriminator used before the pilot is confirmed, and the same seed run without the held output slipped at the same epoch and ended 60.3 Hz off, so the slip comes from the stimulus and the pull-in profile, not from the late updates |
| `make coverage` fails on commit 7a629fd: two cover points are unhit without a reason, lnt_loop_chk.c_stale_before_row and lnt_nco_lane_chk.c_host_read_deferred, which no run has hit, restart_in_flight, stale_drop and loss_track_off included. The run also left five entries of `dv/cov/exclusions.txt` that match no unhit point, the entry of lnt_dump_sec.sv lines 120 to 210, whose reason (no secondary-code reads) the run contradicts, and the reasons of lnt_dma_chk.c_fifo_half and lnt_nco_chk.c_handoff in `covergroups.txt`, which irq_sources and manual_waiting_handoff hit | c_stale_before_row needs a record of a stopped or restarted run that reaches lnt_loop before its row is rewritten, and c_host_read_deferred a host read of a slot in a cycle in which the lane's read port is free and its write-back writes that slot; no test aims at either. The entries and reasons were left as they are; the rest of the reasons were not rechecked against this run
| The handoff section of the specification understates how far an NH sign change moves the B1I peak: with 1 ms blocks it reaches 600 Hz or more | a mode 1 request after a loss whose grid reaches beyond 500 Hz from D_last (5 bins of 250 Hz, or 3 bins of more than 250 Hz) could be handed off past what pull-in absorbs; `make reacq-study` shows the 504 Hz case of acq_reacq |
| acq_reacq_all does not check that no channel is handed off twice or that the queue ends empty, and a channel that fails its pull-in could fail it for a reason outside R15 | acq_reacq_all_queue checks both, with the engine off so that channel requests fill the queue; it passed (109.3 million core cycles on commit 7b7c712), and acq_reacq_all is kept beside it |
| The lock profile of the joint tests (a 30 Hz third-order PLL) loses carrier lock 68 to 100 epochs after the start under 300 Hz/s at plus or minus 49.9 kHz in the floating-point model, in modes 5 and 1 (model test test_doppler_ramp, listed: 3, 0, 2 and 0 of 50 starts hold 300 epochs in the CI run of commit 7a629fd). joint_doppler_ends_coherent ends after 16 epochs, before that | the pull-in profile leaves the acceleration state at zero, and the ramp rings the lock PLL, whose poles are damped by about 0.2, to about 0.13 cycle of phase error; at 100 Hz/s or with a 40 Hz lock PLL 50 of 50 hold. A profile choice, not traced on the RTL |
| Between epochs 15 and 35 of the 60-epoch Doppler-end runs, with PLL_LOCKED clearing now and then, the records sat 4 to 15 Hz to the side the ramp pulls away from (14.7 Hz at epoch 27 of joint_doppler_ends, seed 2, commit cb29538 with the RTL of 3b5c75f), above the 12.1 Hz bound that the last record must meet | not traced; a seed whose last record fell in such a stretch would fail |
| A fault in lnt_dma_ring that takes the wrap select of the threshold compare from bit 23 of WPTR - RPTR instead of its sign bit passes every test; it was found by trying twelve one-line faults on the threshold lines against dma_rings, irq_sources and dma_ring_full, and dma_rings kills the other eleven | the fault changes the event only where WPTR and RPTR lie 2^23 words or more apart, so only in a ring of over 8 million words after as many words were written, which no simulation run reaches. No bound checker or proof compares the threshold event with the specification's rule at the full pointer width |
| CHIP_UNDERRUN is not raised at the top level | the refill of the prefetch buffers has the SRAM port first, so no event at the ports causes an underrun, and the code memory's own bench raises it |
| B1C data symbol records do not appear in full_load | the specification forms them in mode 4 only, and full_load runs every channel in joint mode |
| psum_loss reaches the partial-sum loss path only by holding lnt_dump's outputs from the testbench | the dump queue drops integrations rather than hold lnt_dump back, and the record path drops records rather than hold the queue, so no port stall reaches the FIFOs |
| The clock-crossing check of synthesis and layout bounds each crossing path's delay (one core period), not the setup and hold window of a synchronizer's first flop, the time a metastable first flop takes to resolve or the clock skew within each domain, and nothing in the layout keeps a synchronizer's flops together | these are taken to fit in the period that the bound leaves spare of the two flops of margin that the link state has over the write pointer and the fired toggle. ASAP7 has no synchronizer cell, so the chains are ordinary flops, and no resolution time was computed for them |
| The dump record's N of an integration that runs on after a lost partial sum counts from the epoch of its first partial sum to its closing epoch, where the specification counts the epochs whose first half arrived | the two differ only when an integration loses its closing partial sum and a first half as well; found by reading lnt_dump_sum, not traced in a test |
| Detection at 35 dB-Hz from one 4 ms snapshot is not reliable, so acq_unit asserts detection at 45 dB-Hz and checks 35 dB-Hz bit for bit only; a LOOP_F_TICK change during a search and a cancel in the last cycles of a replay are not covered | the peak and the second peak are about equal at 35 dB-Hz in the model |
| The acquisition replica advances at most one hypothesis per group, so LOOP_F_TICK must stay below 429,496,730 (about twice the nominal rate) | the specified replay formula allows more |
| The NCO words array saved only 130 registers (`make synth` of its branch: 222,668 against 222,798), and the NCO contexts sit in flops | the words no longer ride the slot stream, the partial-sum FIFOs and the dump pipeline, but the three words arrays (16 rows of 247 bits each, 3,952 bits) are under the 4,096-bit line and so are flops too; the platform has no register-file macro shallower than 128 rows |
| Each engine's partial-sum FIFO holds 8 entries of 519 bits (4,152 bits) in flops, 56 bits over the 4,096-bit line (it was 6,120 bits with the NCO words). The synthesis summary's count of arrays in flops over 4,096 bits reads 0 because the FIFO is a packed vector | the entry holds the channel, generation, epoch, flags, wipe phases, parity (51 bits) and 18 sums of 26 bits; a slot number instead of the channel saves 2 bits only, and an 8-deep FIFO would leave a 128-row register-file macro mostly empty |
| A loop write landing in the cycle that a dump closes, and a B1I bit transition mid-integration in automatic operation, have no top-level test | the loop cannot be aimed at one cycle from the testbench, and the bit grid keeps automatic integrations on bit edges; bit_edge covers the transition in manual operation |
| The `one` tests of make test and the long tests are not run in Verilator, and neither are the Verilator runs of `make test-long-full` | each takes Verilator about two and a half times as long as the simulator |
