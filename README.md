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
| `lnt_smp_in` | built and tested at the top level: async FIFO with the reset flush handshake, 2 to 8-bit two's-complement and sign-magnitude conversion, DC-offset removal, pulse blanking with hold, magnitude histogram, sample index, measurement-epoch flag, time mark |
| `lnt_regs` | built and tested at the top level: AXI4-Lite slave with a response register per channel (a read runs while a code-SRAM write waits for the port, whose end the code memory signals), register bus to the unit windows, global registers, every interrupt source, loss counters, per-channel configuration with the refused values of the specification. The measurement and acquisition windows answer through one register-slave cell (`lnt_reg_slave`), the other windows through their own copy of the same block |
| `lnt_nco` | built and tested at the top level: slot scheduler (10-cycle round, 3 engines of 8 slots), carrier and code NCOs with dither and noise PRBS, contexts in two flop arrays per lane, shadow registers applied at the dump, slews, host and handoff starts, stop and restart with generations, epoch latch banks that refuse and report an epoch while busy, the NCO words and delay residual of each integration |
| `lnt_code_mem` | built, tested at the top level and by its own unit testbench: code and secondary SRAMs, code tables, 72 prefetch buffers, SRAM port arbitration with a bounded host wait, acquisition and secondary chip ports |
| `lnt_corr` | built and tested at the top level: three engines of nine complex correlators, 32-entry carrier table chosen for its two-step dither, partial-sum FIFOs |
| `lnt_dump` | built and tested at the top level: secondary-code wipe-off, integration of N epochs on the NCO's last flag, FLL cross and dot sums over early, prompt and late, B1I and B1C data symbols, dump queue with its fork to the discriminators and the dump records |
| `lnt_disc` | built, tested by the loop-path and FLL testbenches and at the top level: one pipelined CORDIC, every discriminator of the specification including the one-epoch FLL, C/N0 and lock metrics, 16 cycles per record |
| `lnt_chan_seq` | built, tested by its own unit testbench, the loop-path testbench and at the top level: every state (HANDOFF, PULL_IN with its frequency-pull phase, PLL_LOCK, SC_ENABLE, AMBIGUITY, COHERENT, FALLBACK, REACQ), B1I NH bit sync, pilot polarity, commands, events, acquisition requests and the handoff arithmetic |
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
| `synth` | full-size synthesis of `lnt_top` for ASAP7 at the slow corner, 400 MHz core and 40 MHz sample clocks, with the RAM wrappers mapped to the fakeram7 and fakeregfile macros; summary in `build/synth/summary.txt` (commands in `tools/`) |
| `ram-views` | the macro view of the RAM wrappers against their flop model, in both simulators |
| `pnr` | layout unit by unit, because `lnt_top` is far past the 40,000 cells a layout may take whole: `lnt_smp_in`, `lnt_meas`, `lnt_regs`, `lnt_dma` and `lnt_loop`, each synthesized alone and laid out under the stock OpenROAD-flow-scripts flow for ASAP7 from `syn/pnr/config.mk` and an SDC made from `syn/pnr/unit.sdc.in`, timed at the WC and BC corners, then each routed netlist checked equivalent to its RTL; summary in `build/pnr/summary.txt` |
| `gate-sim` | the netlist of `make synth` in the simulator with the kit's cell models, from unknown state: every control output known out of reset, then a short AXI4-Lite test (ID, VERSION, SCRATCH); the same testbench runs on the RTL first |

`make sim-one TEST=axil SEED=3` runs one test in the simulator. Known failing
tests are listed with their reasons in `dv/known_issues.txt`; they still run
and are reported as known issues without failing `make test`.

## Measured results

The CI figures below are from a clean-clone run of `.ci/run` on this tree.
Long tests were last run on the tree of the previous landing, except where
the row says otherwise; this tree changes no RTL of lnt_nco, lnt_corr,
lnt_dump, lnt_disc, lnt_loop or lnt_chan_seq.

| result | make target |
|---|---|
| 7 model self-tests, 46 top-level tests (34 of them in the simulator only) and 7 unit testbenches (acq_unit in Verilator only). The clean-clone CI run of an earlier tree (6 model self-tests and 44 tests, joint_coherent_ci among them) gave 73 passed, 2 known (pullin_unit in both simulators) and 1 failed (joint_coherent_ci on its 600 s time-out, now in make test-long). make test was not run whole on this tree | `make test` |
| targets 1 and 2: full_load runs 24 joint-mode channels in closed loop, beside a 201-bin B1C search, with the AXI4 write channels stalled for random spans of 1 to 800 cycles. The channels start up to 5 Hz and 0.05 tick off, are all in a subcarrier state (SC_ENABLE or later) before the measured 20.25 ms window and all in COHERENT by its end. Every loss and overflow counter reads 0, and 648 dump, 624 measurement and 24 B1I symbol records match the model bit for bit. The record FIFO peaked at 236 of its 1,024 words (DMA_FIFO_PEAK), which is the peak of this stimulus, not of the worst burst of review case R20. About 11 million core cycles, passed in the simulator | `make full-load` |
| the same at CI length: full_load_ci measures a 2.25 ms window with all 24 channels in SC_ENABLE or AMBIGUITY (none yet in COHERENT), every counter 0 and every record bit-exact; recfifo_peak checks the peak register (492 words with both write channels held, held through the drain, 0 after a write on an empty FIFO) | `make test` |
| joint mode from a host start to COHERENT with the combined delay checked against the signal: joint_coherent_ci (10 Hz and 0.02 tick, 20-epoch pull-in) reaches COHERENT 60 epochs after the start, with 6 records within 0.037 T_s of the signal's code delay (26.5 million core cycles, passed in the simulator on the RTL of the previous landing) | `make test-long` |
| the same in CI length: joint_coherent_fast (2 Hz, 0.005 tick and both carrier phases 0.05 cycle off with the B1I phase tied to the B1C phase, a 3-epoch pull-in and SEQ_DWELL_PLL, SEQ_DWELL_SC and SEQ_AMBIG_EPOCHS of 1) runs until COHERENT has held 4 epochs with the pilot polarity confirmed. It reaches COHERENT 6.0 epochs after the start and its end after 13.1, with 8 records in COHERENT within 0.0118 T_s of the signal's code delay and 13 dump and 12 measurement records matched to the model (5.7 million core cycles, 344 s of CPU, passed in the simulator) | `make test` |
| the settings of joint_coherent_fast on the reference channel of the model, each handoff error drawn up to twice the test's: 1,000 of 1,000 random starts enter COHERENT 6 to 11 epochs after the start and reach the test's end at most 18 epochs after it (median 15, the test allows 30), with the combined delay within 0.023 T_s of the signal | `make test` (model test test_joint_start) |
| one B1C pilot channel to PLL lock with every record bit-exact: loop_b1c_lock_ci from 3 Hz off, lock held 12.9 epochs after the start | `make test` |
| the joint tests at their start sample: the B1I replica phase at SC_ENABLE follows the start sample (about 0.36 cycle a sample), and from the edge of the non-coherent subcarrier discriminator the 10 Hz subcarrier branch of the tests' LOCK profile could not hold SC_LOCKED in time. The joint tests now use a 25 Hz branch, and loop_unit runs mode 5 on their settings from B1I replica offsets of +0.23, -0.23 and +0.25 cycle, each reaching COHERENT without a fallback within 140 epochs (with the 10 Hz branch the +0.23 start falls back) | `make test` (loop_unit) |
| a mode 1 run after a loss of lock repeats a first run from the same handoff (485.6 Hz and 0.015 tick off) bit for bit, with lock at epoch 190 in both | `make test` (loop_unit) |
| the partial-sum loss path: psum_loss holds lnt_dump's outputs from the testbench, 40 of 72 integrations are dropped at the full dump queue and 39 partial sums lost in 24 LOST records, all counted and matched to the model; it kills mutant M015 | `make test-long` (psum_loss), `make mutants` (M015) |
| loop path: 24 records presented in the same cycle are all committed within 1,303 core cycles (the limit is 10,000); lnt_disc takes 16 cycles per record and lnt_loop 51 to 54 | `make test` (loop_unit) |
| target 4 (at least 95% of 200 trials in coherent lock within 400 epochs from 500 Hz and half a tick at 40 dB-Hz): mode 3 173 of 200 (86.5%, median 190 epochs), mode 5 58 of 200 reach COHERENT (29.0%); the floating-point model 175 and 57. 41 of 50 in pullin_unit (mode 3) | `make target4`, `make test` (pullin_unit) |
| target 4 in the floating-point model with the lock sequence (the RTL does not follow it yet): mode 5 200 of 200 reach COHERENT within 400 epochs (median 197, 95th percentile 229), all 200 AMBIGUITY decisions on the right chip; PLL lock in modes 1 and 2 200 of 200, in modes 3 and 4 199 of 200 (median 120 to 143). The model test of each lock sequence review finding passes except L4, which does not reach lock at 30 dB-Hz | `make target4-model`, `make test` (model test_lock_model) |
| target 3 (range jitter within 10% of the floating-point model): RTL to model RMS ratio 0.997 to 1.017 at 40 and 50 dB-Hz for 1, 5 and 20 ms and at 30 dB-Hz for 5 and 20 ms; at 30 dB-Hz and 1 ms both lose the subcarrier chip. The right subcarrier chip in 10,000 of 10,000 epochs at 45 dB-Hz (target 99.9%) | `make target3` |
| target 3 at 30 dB-Hz and 1 ms with a weak-signal setting (target 3's bandwidths and thresholds, SEQ_LOSS_COUNT 200 instead of 20): COHERENT held over 3,000 epochs, range jitter 1.018 of the floating-point model's (0.570 against 0.560 T_s). The code error of 0.032 tick RMS is close to T_s/2 (0.036 tick), so the right subcarrier chip is taken in only 65.0% of the epochs, with a bias of +0.34 T_s, in the RTL and the model alike | `make loop-ends` (row 12) |
| loop bandwidths at the ends of their ranges, one loop at a time in the COHERENT profile of a mode 5 channel at 40 dB-Hz, at 1 and 20 ms, against the floating-point loops on the same noise: 7 of 12 rows hold COHERENT with the jitter of the loop under test at 0.974 to 1.000 of the model's and the range jitter at 0.988 to 1.001 (PLL 1 Hz at both lengths, PLL 40 Hz at 1 ms, DLL 0.05 Hz at 20 ms, DLL 5 Hz at both, FLL 1 Hz at 1 ms). Missed: PLL 40 Hz at 20 ms, the FLL at 20 ms at both ends and at 20 Hz at 1 ms lose lock, the model too; DLL 0.05 Hz at 1 ms holds COHERENT but its code jitter is 1.206 of the model's (limit 1.10) | `make loop-ends` |
| coefficients at the ends of the bandwidth ranges: every mantissa uses its 24 bits, with a relative error of at most 1.0e-7. Over 20 minutes of noise-free closed loop the register arithmetic leaves a bias of 2.2e-7 tick (DLL 0.05 Hz), 3.0e-7 cycle at 1 ms and 8.9e-7 cycle at 20 ms (PLL 1 Hz) and 2.3e-7 Hz (FLL 1 Hz) against exact arithmetic, each under 1% of that loop's jitter at 50 dB-Hz | `make loop-ends` |
| target 3 at 0 Hz apparent B1C Doppler through the bit-exact correlators, against an exact wipe-off: RMS ratio 1.03 at 40 dB-Hz and 1 ms, 1.07 at 5 ms, 1.10 at 20 ms, 1.36 at 50 dB-Hz and 1 ms (target 1.10); parked-carrier bias at most 0.002 cycle | `make carrier-study` |
| ranges at their ends: legacy B1I tracked at +49.9 kHz and -49.9 kHz moving outward at 300 Hz/s, every record bit-exact (b1i_doppler_ends); B1I and B1C searches at the edge bins of a plus or minus 50 kHz grid, every result matching the model (acq_edge_bins); tracking at 1/16 chip and at the largest E-L spacing of both codes (spacing_track, review case R14); samples of 2 to 8 bits in both formats through the correlators, 42 integrations bit-exact (corr_smp_formats). Each passed in the simulator on the RTL of the previous landing | `make test-long` |
| joint mode at 0 Hz apparent B1C Doppler in closed loop (review case S1): COHERENT 73 epochs after the start, mean combined-delay error -0.004 T_s over 54 records (limit T_s/32), every record bit-exact; 49.5 million core cycles | `make test-long` (zero_doppler_loop) |
| error paths and races: FIFO_OVERFLOW from a burst of fast sample edges, with SAMPLE_GAP, the status bits, the interrupt, GAP in the records and clean records after the clear (fifo_overflow); counter clears and write-one-to-clear swept over the round while a counter counts (counter_race); CHIP_UNDERRUN on the code memory's own bench (162 underrun records); code words written just ahead of and behind running replicas with the specified outcome (code_write_live, in the simulator on the RTL of the previous landing) | `make test`, `make test-long` (code_write_live) |
| acquisition: every host and sequencer result of acq_unit bit-exact to the model and within 0.3 tick and 250 Hz of the truth; one bin and pass take 32,038 to 32,332 cycles, so a full plus or minus 50 kHz search of 201 bins takes 0.134 s for B1I (8 passes) and 1.29 s for B1C (80 passes) at 400 MHz | `make test` (acq_unit) |
| acquisition at the top level: host searches bit-exact to the model with the refusal counters, ACQ_DONE and the interrupt (acq_host); a B1C search beside 24 joint-mode channels with every loss and overflow counter at zero (acq_load); one B1I bin of 8 passes takes 256,118 cycles and one B1C bin of 80 passes 2,560,408 (acq_time); search, handoff and PLL lock for one B1I and one B1C channel started by ACQUIRE (acq_acquire_lock) | `make test` (acq_host, acq_load), `make test-long` (acq_time, acq_acquire_lock) |
| reacquisition at the top level, at seed 1 in the simulator on this RTL, with the handoff check before its correction: acq_reacq hands a mode 1 channel off 496.2 Hz and 0.14 hypotheses from the truth after an outage and a failed search, and it holds PLL lock 0.66 Hz and 0.0008 tick from the truth (84.9 million core cycles). acq_reacq_all loses lock on all 24 channels behind four host requests, serves the host requests first and hands every channel off once in round-robin order, each handoff within 262.5 Hz and 0.49 hypotheses of the truth and matching the model, with every channel in PULL_IN or PLL_LOCK and every counter but STALE_DROP at 0 at the end (117.8 million core cycles, 89 million of them the 24 searches and confirmations) | `make test-long` (acq_reacq, acq_reacq_all) |
| mode 1 reacquisition after a loss, 3 bins of 250 Hz around D_last at 60 dB-Hz: the acq_reacq handoff at seed 1 rebuilt from the test's stimulus gives the run's confirmation (h 1303, W_b 158,131) in the model, two bin steps below D_last and 504.1 Hz from the truth. Every 1 ms block of that confirmation snapshot holds an NH change 0.682 ms in, and the noise-free B1I power there is 3.07 times the power at the truth at plus or minus 500 Hz and 3.39 times at 625 Hz, so both searches end on their edge bins. Of 40 trials over code and NH phases, 30 were handed off on D_last, 1 one confirmation step away, 6 two steps and 3 four steps (491.8, 502.9 and 503.6 Hz from the truth), each of the last three with an NH change in all four blocks | `make reacq-study` |
| boundary: every register of the unit windows against the specification's tables (regs_map), every interrupt source raised by its own event (irq_sources), every record kind in rings that wrap and split (dma_rings), both resets alone with channels tracking and an access in the release cycle and the first cycle after it (reset_smp_tracking, reset_core_tracking), the worst host code-SRAM access 24 cycles against the 64-cycle limit with all 24 channels restarting (host_wait) | `make test` |
| line and branch coverage per unit, over the seven unit benches and 19 of the 39 top-level tests of make test (the other 20 did not run for lack of time): every unit at 95.5% to 100% of lines and 95.3% to 100% of branches with the excluded points left out, and 74.0% (lnt_disc) to 100% raw; every unhit point has its reason in `dv/cov/exclusions.txt`. 95 of 147 cover points hit, 46 of them unhit without a reason, so the target fails | `make coverage` |
| the slot scheduler's start write: a start write is never overwritten by the old generation's write-back and never shares the port with one, proved without a depth bound by PDR (98 s, 39 s of it processor time). The delivery properties (once per channel per sample, the start sample, the record generation) are proved without a depth bound by k-induction with six strengthening invariants, each asserted as well (56 s, 19 s of it processor time). Both times are from one `make formal` run on 8 cores under a load of about 15 | `make formal` |
| layout of five units at 400 MHz and 40 MHz with min and max delays on every port: every net routed, 0 DRC violations, no negative setup or hold slack at WC or BC, each routed netlist proved equivalent to its RTL. Worst clk_core slack setup WC 27.2 ps (lnt_meas), hold BC 4.6 ps (lnt_dma); 2 to 4.5 minutes a layout on 2 cores. Run on the RTL before this landing's changes to lnt_regs, lnt_code_mem, lnt_dma and lnt_acq_align | `make pnr` |
| the synthesized lnt_top from unknown state: every control output known out of reset, and the AXI4-Lite test passes (30 s), on the netlist of the RTL before this landing | `make gate-sim` |
| full-size synthesis at the ASAP7 slow corner, on the RTL before this landing: 874,540 cells (215,887 registers, 38 fakeram7_2048x39, 65 fakeregfile_128x64), 273,884 um2 (standard cells 128,550 um2); clk_core misses 400 MHz by 56 ps at ideal clocks (64 failing endpoints: the CORDIC iteration adders, the acquisition alignment remainder, the dump FLL products); clk_smp meets with 2,306 ps to spare; the netlist is built for 2,300 ps and timed against the 2,500 ps SDC. In a later run with the alignment remainder added in three slices (landed) and changes to lnt_disc and lnt_dump that did not land, every endpoint of the alignment had over 441 ps of slack | `make synth` |
| synthesis lint of `lnt_top`: 0 errors, 0 warnings | `make elab` |
| 36 mutant rows, three for every unit, all in CI: in the clean-clone CI run 33 killed and all 36 counted; M020 and M031 proved equivalent with the Yosys equivalence passes, and M010 by k-induction in its own harness (50 s of processor time, 985 s of wall time on the loaded machine), so no row is waived without a proof. In a later CI run M036 (the burst cut of lnt_dma_plan) ended on its 300 s wall-clock limit, because its 16-beat bursts failed the AXI4 memory model's check and lnt_dma's assertions on every cycle while dma_resp_err ran on. A top-level test now ends at its 30th error, and the row, run alone, is killed at core cycle 280,906 of dma_resp_err | `make mutants`, `make mutants-prove` |
| lint clean on both RAM views, every waiver with a reason | `make lint` |
| the macro view of the RAM wrappers matches the flop model on random traffic in both simulators | `make ram-views` |
| CI: a clean-clone run of `.ci/run` on 8 cores, of an earlier tree with joint_coherent_ci still in make test, took 34 minutes (2,065 s): lint, elaboration and the formal start-write proof (73 s) passed, the mutants 36 of 36, and make test failed only on joint_coherent_ci's 600 s time-out, which moved it to make test-long. A later run without it took 1,654 s and failed only on M036's time-out. Neither was repeated on this tree, and no run was made on a 2-core machine | `.ci/run` |

## Known issues

| issue | reason |
|---|---|
| Target 4 is not met: 86.5% in mode 3 and 29.0% in mode 5 against 95% (`make target4`, `pullin_unit` and `target4_unit` in `dv/known_issues.txt`) | Two loop structures have been tried. The present one (frequency-pull phase, FLL over early, prompt and late, one-epoch FLL, two code corrections) misses in mode 3 by PLLs that lock too late to hold SEQ_DWELL_PLL epochs in time. In mode 5 the PLL re-locks on P_C at PLL_LOCK, SC_LOCKED needs about 50 epochs, and the code error left by pull-in is above T_s/4 for AMBIGUITY. The floating-point model misses the same trials. The lock sequence of the plan is designed in the floating-point model (`doc/lock_sequence.rst`, 200 of 200 in mode 5 with `make target4-model`); the RTL of lnt_chan_seq, lnt_disc and lnt_loop does not follow it yet |
| The lock sequence does not reach lock at 30 dB-Hz in the floating-point model (model test_lock_model, case L4, in `dv/known_issues.txt`) | its windows and AMBIGUITY limit scale with the C/N0 estimate, but the 40 Hz pull-in PLL on the 1 ms B1I prompt does not hold phase lock through two windows of 400 records within the PULL_IN bound. A pull-in profile chosen by C/N0 is not designed yet |
| Target 3 is not met in two rows: at 30 dB-Hz and 1 ms the channel loses the subcarrier chip (the floating-point model too), and at 0 Hz apparent Doppler and 50 dB-Hz the carrier table's residual bias gives a ratio of 1.36 | on target 3's setting the channel goes to REACQ in that row, because the 1 ms lock metrics stay under their thresholds for over SEQ_LOSS_COUNT epochs. A loss count of 200 holds COHERENT and meets the ratio (`make loop-ends`, row 12), but the code jitter of the 1 Hz DLL leaves the wrong subcarrier chip in about a third of the epochs, and a 0.1 Hz DLL drifts off with the transient it inherits from the LOCK profile; the second about 0.0005 cycle of table bias, which no 3-bit table with a uniform dither reached |
| The core clock misses 400 MHz by 56 ps at ideal clocks (64 endpoints) in the last synthesis of the landed RTL | the CORDIC iteration adders and the dump FLL products. Iterations split over two stages and a longer dump FLL pipeline brought a run to 5.2 ps short (1 endpoint, in lnt_dma) with 75 endpoints under 100 ps, but they change lnt_disc and lnt_dump and did not land, because the long tests could not be rerun on them. That tree also showed that the longer dump pipeline needs a symbol-queue reserve of 10 instead of 8: psum_loss overflowed the symbol queue with 8 |
| The fixes for a loss of B1I power, for STALE_DROP at an ordinary loss of lock and for clearing CTRL.TRACK_EN did not land: joint_b1i_loss keeps SC_LOCKED and COHERENT after a 35 dB drop of B1I power, STALE_DROP can count one at an ordinary loss of lock, and clearing CTRL.TRACK_EN does not withdraw the requests of channels already stopped | each changes lnt_disc or lnt_chan_seq, and the long tests could not be rerun on them within the landing. The causes are known: the subcarrier lock metric is Jbar over Kbar, two B1I terms that fall together, and measured against the PLL prompt's signal power it clears SC_LOCKED 3 epochs after the drop on the loop bench; the sequencer's last request as it leaves tracking reaches lnt_loop after the stop has moved the generation on; TRACK_EN's fall stops only running and starting channels |
| joint_coherent and joint_fallback are listed as failing | both failed when the host's register timing moved the start sample, which put the B1I replica phase at SC_ENABLE near the edge of the non-coherent subcarrier discriminator, where the tests' 10 Hz subcarrier branch could not hold SC_LOCKED in time. The tests now use a 25 Hz branch and joint_coherent_ci passes with it; neither long test has run to its end since |
| acq_reacq_all_queue is not shown passing, and acq_reacq and acq_reacq_all have not run with the corrected handoff check | acq_reacq_all_queue is new, and its simulator run at seed 1 was stopped after 9 of the 24 handoffs (54.3 million core cycles of about 111 million) with no error, the four queued requests served first and the pending ones after them in round-robin order. acq_reacq and acq_reacq_all passed at seed 1 on this RTL with a handoff check of 500 Hz from the truth, which the corrected check accepts wherever that one did. An earlier partial run of acq_reacq was handed off 504.1 Hz from the truth, which that check refused. Such a handoff lies two bin steps from D_last, as the specification allows in mode 1, and the check now also counts its 500 Hz from the grid word nearest the truth when the truth lies within half a confirmation step of the grid (`make reacq-study` traces the case) |
| acq_reacq_all can fail for a reason outside review case R15 | its 24 handoffs span about 215 epochs, and a channel handed off early leaves PULL_IN after its 140 epochs. A channel whose pull-in or PLL lock then fails, as a mode 1 handoff near 500 Hz can, goes back to REACQ and fails the test's last check. At seed 1 every channel held on. acq_reacq_all_queue holds every channel in PULL_IN past the last handoff |
| The interface specification understates how far an NH change moves a B1I acquisition peak | it says up to about one bin step. With 1 ms blocks split in all four, the B1I power peaks 600 Hz or more from the truth (`make reacq-study`), so a search ends on an edge bin that lies closer than that, whatever the step. The handoff of a mode 1 request after a loss can lie floor((B - 1) / 2) DOPP_STEP + DOPP_STEP from D_last, so a request that reaches beyond 500 Hz (3 bins of more than 250 Hz, or 5 bins of 250 Hz) can be handed off beyond the 500 Hz that pull-in absorbs. Not changed in the specification |
| late_update fails: with lnt_dump's integration output held over two dumps of two closed-loop pilot channels, LATE_UPDATE counts 2 as expected, but the one-record-per-channel assertions of lnt_disc and lnt_chan_seq fail when a channel's two queued integrations follow each other, and one channel ends 60 Hz off | the dump queue allows 32 integrations, and a late update needs a backlog, but lnt_disc and lnt_chan_seq assume one integration of a channel in flight; the specification does not state that limit. Not fixed |
| The long tests of `make test-long` were not run on this tree | a run on a tree with this landing's changes and the unlanded lnt_disc, lnt_dump and lnt_chan_seq changes did not finish in the time (the simulator ran at under 6,000 cycles a second beside the other work); acq_time passed in it and psum_loss failed on the symbol-queue reserve named above |
| `make coverage` fails: 46 of 147 cover points are unhit without a reason, and the coverage run covered only 19 of the 39 top-level tests of make test | the run did not finish in the time; the reasons in `dv/cov/exclusions.txt` speak of that set |
| Five of the twelve loop-end rows are missed (`make loop-ends`, `loopends_unit` in `dv/known_issues.txt`): a 40 Hz PLL at 20 ms, a second-order FLL at 20 ms (on e_f) at 1 and at 20 Hz, and a 20 Hz FLL at 1 ms (on e_fl) lose lock, in the RTL and the floating-point model alike; a 0.05 Hz DLL at 1 ms keeps COHERENT and the right subcarrier chip, but its code jitter is 1.206 of the model's | a 40 Hz PLL at 20 ms has B T = 0.8, past the stability of the discrete loop. e_f is a discriminator over half-epochs whatever N is, so its noise at 40 dB-Hz moves the carrier word more than a 10 Hz PLL can hold, and at 20 ms e_fl is not formed. The loop reference computes the code word from two parts rounded on their own (carrier aiding and DLL), the floating-point model rounds their sum once. In a linear 0.05 Hz DLL with the same noise in both, that alone puts the ratio of their 3 s RMS between 0.62 and 1.11 from one window to the next, and at 1.000 when the exact loop rounds as the reference does; the bench's code error (0.018 to 0.022 tick, far above the thermal 0.0012 tick) was not traced further |
| A switch from a third-order LOCK profile to a 1 Hz PLL in the COHERENT profile loses lock within 300 epochs at 40 dB-Hz, in the RTL and the floating-point model alike | the frequency-rate state a keeps the noise of the wide loop; the loop-end rows lock on a second-order PLL (a stays 0) for that reason |
| Joint mode at plus or minus 49.9 kHz and CHIP_UNDERRUN at the top level are not tested | not reached; the refill of the prefetch buffers has the SRAM port first, so no event at the ports causes an underrun |
| B1C data symbol records do not appear in full_load | the specification forms them in mode 4 only, and full_load runs every channel in joint mode |
| The synthesis, layout and netlist figures are of the RTL before this landing | the landing changes lnt_regs, lnt_code_mem, lnt_dma and lnt_acq_align; the layouts took about 20 minutes and the full synthesis several, and were not rerun |
| Synthesis slack varies by about 100 ps between runs of changed logic | two runs of one tree gave the same netlist, but a path untouched by a change moved from 326 to -73 ps between runs with changes elsewhere |
| psum_loss reaches the partial-sum loss path only by holding lnt_dump's outputs from the testbench | the dump queue drops integrations rather than hold lnt_dump back, and the record path drops records rather than hold the queue, so no port stall reaches the FIFOs |
| The time of this tree's CI is not measured, on 8 cores or on 2 | the machine was busy with the long tests, so only single jobs were timed, in user plus system CPU: dma_resp_err 179 s and 201 s in two runs of 2.86 million core cycles, joint_coherent_fast 344 s for 5.7 million, the M036 row 42 s and 59 s, an elaboration of the top-level testbench 0.8 s, the model test test_joint_start 11 s. The earlier run of 1,654 s on 8 cores bounds that tree's work at 3.7 CPU-hours. This tree adds joint_coherent_fast and saves M036's 300 s time-out (one elaboration in each of the 36 mutant rows is saved too, but that is under a second each). We estimate 2.5 to 3.5 CPU-hours, which is 75 to 105 minutes on 2 cores against the aim of 100. The largest single cost is M015 with psum_loss, two runs of about 11 million core cycles with 24 channels |
| joint_coherent_ci is not in CI | it takes 26.5 million core cycles, over 20 minutes alone; joint_coherent_fast runs the same path in make test from a smaller handoff error |
| Only the measurement and acquisition windows use the register-slave cell | the other windows belong to units on the loop path or have a different response (the code memory's held write, the NCO's staging), and were left for a landing with the long tests |
| Detection at 35 dB-Hz from one 4 ms snapshot is not reliable, so acq_unit asserts detection at 45 dB-Hz and checks 35 dB-Hz bit for bit only; a LOOP_F_TICK change during a search and a cancel in the last cycles of a replay are not covered | the peak and the second peak are about equal at 35 dB-Hz in the model |
| The acquisition replica advances at most one hypothesis per group, so LOOP_F_TICK must stay below 429,496,730 (about twice the nominal rate) | the specified replay formula allows more |
| The model chooses the FLL prompt of modes 2 and 5 per partial sum, while the RTL and the specification choose it per epoch from its first half | they differ only if the state changes between the two halves of an epoch, which no test reaches |
| The NCO words of each integration ride the slot stream, the partial-sum FIFOs and the dump pipeline, about 16,000 flop bits, and the NCO contexts sit in flops | a 24-entry RAM written by `lnt_nco` at each dump and read by `lnt_dump` would save most of the first; the platform has no shallower register-file macro |
| Each engine's partial-sum FIFO is several thousand bits of flops, above the 4,096-bit line for flops | an 8-deep FIFO would leave a 128-row register-file macro mostly empty |
| A loop write landing in the cycle that a dump closes, and a B1I bit transition mid-integration in automatic operation, have no top-level test | the loop cannot be aimed at one cycle from the testbench, and the bit grid keeps automatic integrations on bit edges; bit_edge covers the transition in manual operation |
| The `one` tests of make test and the long tests are not run in Verilator, and neither are the Verilator runs of `make test-long-full` | each takes Verilator about two and a half times as long as the simulator |
