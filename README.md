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
| `lnt_regs` | built and tested at the top level: AXI4-Lite slave with a response register per channel (a read runs while a code-SRAM write waits for the port, whose end the code memory signals), register bus to the unit windows, global registers, every interrupt source, loss counters, per-channel configuration with the refused values of the specification. The measurement, acquisition, dump and loop windows answer through one register-slave cell (`lnt_reg_slave`) |
| `lnt_nco` | built and tested at the top level: slot scheduler (10-cycle round, 3 engines of 8 slots), carrier and code NCOs with dither and noise PRBS, contexts in two flop arrays per lane, shadow registers applied at the dump, slews, host and handoff starts, stop and restart with generations, epoch latch banks that refuse and report an epoch while busy, the NCO words and delay residual of each integration |
| `lnt_code_mem` | built, tested at the top level and by its own unit testbench: code and secondary SRAMs, code tables, 72 prefetch buffers, SRAM port arbitration with a bounded host wait, acquisition and secondary chip ports |
| `lnt_corr` | built and tested at the top level: three engines of nine complex correlators, 32-entry carrier table chosen for its two-step dither, partial-sum FIFOs |
| `lnt_dump` | built and tested at the top level: secondary-code wipe-off, integration of N epochs on the NCO's last flag, FLL cross and dot sums over early, prompt and late, B1I and B1C data symbols, dump queue with its fork to the discriminators and the dump records |
| `lnt_disc` | built, tested by the loop-path and FLL testbenches and at the top level: one pipelined CORDIC with each iteration over two stages, every discriminator of the specification including the one-epoch FLL, C/N0 and lock metrics (the subcarrier lock metric against the PLL prompt's signal power), 16 cycles per record and 100 cycles from a record's start to its offer |
| `lnt_chan_seq` | built, tested by its own unit testbench, the loop-path testbench and at the top level: every state (HANDOFF, PULL_IN with its frequency-pull phase, PLL_LOCK, SC_ENABLE, AMBIGUITY, COHERENT, FALLBACK, REACQ), B1I NH bit sync, pilot polarity, commands, events, acquisition requests and the handoff arithmetic. The record that stops a channel sends no loop request, and clearing CTRL.TRACK_EN stops every channel and withdraws every acquisition request |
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
| `dv/unit/` | unit testbenches: `code_mem`, `seq` (the sequencer alone), `handoff` (the handoff arithmetic and start path), `fll` (the FLL sums and the one-epoch discriminator), `acq` (the acquisition engine), `loop`, `pullin`, `target3`, `target4` (the loop path in closed loop with model correlator outputs), and `carrier` (the carrier table study) |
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
make -k mutants test lint elab formal FORMAL_PROOFS=nco_once:writes
```

The formal goal there runs only the proof of the start write (decided in
about a minute). `make formal` alone also runs the delivery proof, which is
not decided yet (see the known issues).

Every target runs on all cores (`JOBS`, by default `nproc`) unless `-j` is
given, and one call runs the jobs of all its goals in one graph, in goal order,
so the mutant rows start early beside the tests.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the synthesizable build (flop and macro views of the RAMs) and on the simulation build |
| `test` | the C++ model self-tests, every test in `dv/tb/tests.txt` and every unit testbench, with assertions on, on fixed seeds. Tests and benches run in both simulators, except those marked `one` in the list and `acq_unit`, which run in one simulator only, because each takes Verilator several minutes |
| `elab` | synthesis lint of `lnt_top`: no latch, combinational loop, undriven or multiply driven net |
| `mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run in the simulator against its test. A row counts only if that test passed on the unchanged RTL in the same call |
| `test-full` | every test and bench of `test`, each in both simulators |
| `test-long` | the tests marked `long` in `dv/tb/tests.txt`, in the simulator: the closed-loop runs to lock and the top-level acquisition runs, tens of millions of core cycles each, outside CI |
| `test-long-full` | the same in both simulators (Verilator takes about two and a half times as long) |
| `full-load` | targets 1 and 2 of the requirements: full_load in both simulators, outside CI (about 11 million core cycles); its shorter run full_load_ci is in `make test` |
| `coverage` | Verilator line, branch and covergroup coverage of the RTL over the tests of `make test` and the unit benches, with a report per unit; outside CI |
| `formal` | the SymbiYosys proofs in `dv/formal` |
| `target3`, `target4` | targets 3 and 4 of the requirements on the loop-path testbench, outside CI |
| `carrier-study` | the carrier table's parked bias and the 0 Hz rows of target 3 through the bit-exact correlators, outside CI |
| `synth` | full-size synthesis of `lnt_top` for ASAP7 at the slow corner, 400 MHz core and 40 MHz sample clocks, with the RAM wrappers mapped to the fakeram7 and fakeregfile macros; summary in `build/synth/summary.txt` (commands in `tools/`) |
| `ram-views` | the macro view of the RAM wrappers against their flop model, in both simulators |
| `pnr` | layout unit by unit, because `lnt_top` is far past the 40,000 cells a layout may take whole: `lnt_smp_in`, `lnt_meas`, `lnt_regs`, `lnt_dma` and `lnt_loop`, each synthesized alone and laid out under the stock OpenROAD-flow-scripts flow for ASAP7 from `syn/pnr/config.mk` and an SDC made from `syn/pnr/unit.sdc.in`, timed at the WC and BC corners, then each routed netlist checked equivalent to its RTL; summary in `build/pnr/summary.txt` |
| `gate-sim` | the netlist of `make synth` in the simulator with the kit's cell models, from unknown state: every control output known out of reset, then a short AXI4-Lite test (ID, VERSION, SCRATCH); the same testbench runs on the RTL first |

`make sim-one TEST=axil SEED=3` runs one test in the simulator. Known failing
tests are listed with their reasons in `dv/known_issues.txt`; they still run
and are reported as known issues without failing `make test`.

## Measured results

| result | make target |
|---|---|
| 6 model self-tests, 39 top-level tests (28 of them in the simulator only) and 7 unit testbenches (acq_unit in Verilator only): 67 passed, 0 failed, 2 known (pullin_unit in both simulators) | `make test` |
| targets 1 and 2: full_load runs 24 joint-mode channels in closed loop (PULL_IN, 1 ms integrations) that dump in the same rounds, beside a 201-bin B1C search, with the AXI4 write channels stalled for random spans of 1 to 800 cycles (about 4,700 spans per channel, peak 800). Every loss and overflow counter reads 0, and all 528 dump records and 504 measurement records match the model bit for bit, so every correlator dump and every latched NCO phase of the run. It passes in both simulators | `make full-load` |
| the partial-sum loss path: psum_loss holds lnt_dump's outputs from the testbench, 40 of 72 integrations are dropped at the full dump queue and 39 partial sums lost in 24 LOST records, all counted and matched to the model; it kills mutant M015 | `make test-long` (psum_loss) |
| loop_b1c_lock (one B1C pilot channel to PLL lock, every record bit-exact) passes in the simulator on the final tree; loop_stall (the same with AXI stalls of up to 800 cycles) passed before the last rounds' changes and was not rerun; joint_b1i_legacy (mode 1 to PLL lock and NH bit sync) and joint_bpsk_bit_sync (mode 2 bit sync at a random B1I carrier phase) passed at the start of this round, and joint_b1c_data_wrap and joint_bpsk_like with the earlier 20-epoch pull-in dwell, and were not rerun on the final tree; joint_coherent, joint_fallback and joint_b1i_loss are known issues (below); each run is 15 to 63 million core cycles, up to about 28 minutes in the simulator | `make test-long` |
| joint mode from a host start to COHERENT with the combined delay checked against the signal: joint_coherent_ci (10 Hz and 0.02 tick, 20-epoch pull-in) passes in the simulator, COHERENT 60 epochs after the start and 6 records within 0.037 T_s of the signal, 26.5 million core cycles (31 minutes on a loaded machine) | `make test` (joint_coherent_ci) |
| loop path: 24 records presented in the same cycle are all committed within 1,303 core cycles (the limit is 10,000); lnt_disc takes 16 cycles per record and lnt_loop 51 to 54 | `make test` (loop_unit) |
| target 4 (at least 95% of 200 trials in coherent lock within 400 epochs from 500 Hz and half a tick at 40 dB-Hz): mode 3 173 of 200 (86.5%, median 190 epochs), mode 5 58 of 200 reach COHERENT (29.0%); the floating-point model 175 and 57. 41 of 50 in pullin_unit (mode 3) | `make target4`, `make test` (pullin_unit) |
| target 3 (range jitter within 10% of the floating-point model): RTL to model RMS ratio 0.997 to 1.017 at 40 and 50 dB-Hz for 1, 5 and 20 ms and at 30 dB-Hz for 5 and 20 ms; at 30 dB-Hz and 1 ms both lose the subcarrier chip. The right subcarrier chip in 10,000 of 10,000 epochs at 45 dB-Hz (target 99.9%) | `make target3` |
| target 3 at 0 Hz apparent B1C Doppler through the bit-exact correlators, against an exact wipe-off: RMS ratio 1.03 at 40 dB-Hz and 1 ms, 1.07 at 5 ms, 1.10 at 20 ms, 1.36 at 50 dB-Hz and 1 ms (target 1.10); parked-carrier bias at most 0.002 cycle (0.027 with the previous table). Measured before this round's changes, which do not touch the correlators | `make carrier-study` |
| acquisition: every host and sequencer result of acq_unit bit-exact to the model and within 0.3 tick and 250 Hz of the truth; one bin and pass take 32,038 to 32,332 cycles, so a full plus or minus 50 kHz search of 201 bins takes 0.134 s for B1I (8 passes) and 1.29 s for B1C (80 passes) at 400 MHz | `make test` (acq_unit) |
| acquisition at the top level: host searches bit-exact to the model with the refusal counters, ACQ_DONE and the interrupt (acq_host); a B1C search beside 24 joint-mode channels with every loss and overflow counter at zero (acq_load); one B1I bin of 8 passes takes 256,118 cycles and one B1C bin of 80 passes 2,560,408, so a full plus or minus 50 kHz search of 201 bins takes 0.133 s for B1I and 1.29 s for B1C (acq_time); search, handoff and PLL lock for one B1I and one B1C channel started by ACQUIRE, handoffs 204 Hz and 39 Hz off (acq_acquire_lock) | `make test` (acq_host, acq_load), `make test-long` (acq_time, acq_acquire_lock) |
| boundary: every register of the unit windows against the specification's tables (regs_map), every interrupt source raised by its own event (irq_sources), every record kind in rings that wrap and split (dma_rings), both resets alone with channels tracking and an access in the release cycle and the first cycle after it (reset_smp_tracking, reset_core_tracking), the worst host code-SRAM access 25 cycles against the 64-cycle limit with all 24 channels restarting (host_wait) | `make test` |
| full-size synthesis at the ASAP7 slow corner: 874,540 cells (215,887 registers, 38 fakeram7_2048x39, 65 fakeregfile_128x64), 273,884 um2 (standard cells 128,550 um2); clk_core misses 400 MHz by 56 ps at ideal clocks (64 failing endpoints: the CORDIC iteration adders, the acquisition alignment remainder, the dump FLL products) and meets it by the layout estimate; clk_smp meets with 2,306 ps to spare; the netlist is built for 2,300 ps and timed against the 2,500 ps SDC | `make synth` |
| synthesis lint of `lnt_top`: 0 errors, 0 warnings | `make elab` |
| 30 mutant rows over all twelve units, all in CI: 27 killed, M020 proved equivalent, 2 survivors waived with their reasons in the table (M010 and M031, equivalent by inspection) | `make mutants` |
| M020 proved equivalent to the unchanged RTL, from reset, with the Yosys equivalence passes | `make mutants-prove` |
| lint clean on both RAM views, every waiver with a reason | `make lint` |
| the macro view of the RAM wrappers matches the flop model on random traffic in both simulators | `make ram-views` |

Coverage, formal proofs and layout are not run yet.

## Known issues

| issue | reason |
|---|---|
| Target 4 is not met: 86.5% in mode 3 and 29.0% in mode 5 against 95% (`make target4`, `pullin_unit` and `target4_unit` in `dv/known_issues.txt`) | Two loop structures have been tried. The present one (frequency-pull phase, FLL over early, prompt and late, one-epoch FLL, two code corrections) misses in mode 3 by PLLs that lock too late to hold SEQ_DWELL_PLL epochs in time. In mode 5 the PLL re-locks on P_C at PLL_LOCK, SC_LOCKED needs about 50 epochs, and the code error left by pull-in is above T_s/4 for AMBIGUITY. The floating-point model misses the same trials |
| Target 3 is not met in two rows: at 30 dB-Hz and 1 ms the channel loses the subcarrier chip (the floating-point model too), and at 0 Hz apparent Doppler and 50 dB-Hz the carrier table's residual bias gives a ratio of 1.36 | the first needs a profile designed for 30 dB-Hz; the second about 0.0005 cycle of table bias, which no 3-bit table with a uniform dither reached |
| The core clock misses 400 MHz by 56 ps at ideal clocks (64 endpoints), after two rounds of fixes (from 604 ps) | the remaining paths are the CORDIC iteration adders (the next direction waits for a 34-bit carry), the remainder step of the acquisition alignment and the dump FLL product assembly; synthesis variation between runs is about 100 ps, and synthesis at high effort gave 115 ps |
| joint_coherent and joint_fallback failed on this round's tree: lock declared 6 epochs into PLL_LOCK, then SC_ENABLE for 50 epochs without SC_LOCKED holding SEQ_DWELL_SC epochs | not a fault of the RTL. The B1I replica phase against the B1C one at SC_ENABLE follows the start sample (about 0.36 cycle per sample), and the host's new register timing moved it to the edge of the non-coherent subcarrier discriminator, where the tests' 10 Hz subcarrier branch needs longer than SEQ_DWELL_SC + SEQ_LOSS_COUNT (the C++ reference channel on their settings failed 38 of 100 random starts). With a 25 Hz branch the reference reaches COHERENT in 999 of 1,000 starts and loop_unit checks the edge; joint_coherent has not been rerun with it, and the rerun of joint_fallback, whose first part is the same run, reached COHERENT 103 epochs after the start and had not ended when this was written |
| joint_b1i_loss keeps SC_LOCKED and COHERENT after a 35 dB drop of B1I power, so fallback by a real loss of B1I power is not shown | the subcarrier lock metric of the drop is expected near 0.24 against a 0.6 threshold; not traced yet |
| acq_reacq fails: a mode 1 channel handed off again after an outage pulls in but never declares PLL lock, its word drifting about 0.5 Hz per epoch; acq_reacq_all (all 24 channels lose lock and are reacquired) was run once with too short a pull-in dwell and has not been rerun | the same settings lock from a 204 Hz handoff in acq_acquire_lock, so the second run of a channel is suspected; not traced yet. The second takes about 116 million core cycles |
| Of the long closed-loop tests (`make test-long`), only loop_b1c_lock, joint_coherent and joint_fallback were rerun after this round's pipeline changes in lnt_disc, lnt_loop and lnt_dump | each takes up to half an hour; the loop-path benches in `make test` check the words of the changed units bit for bit |
| Synthesis slack varies by about 100 ps between runs of unchanged logic | a path with under about 100 ps of slack cannot be called safe from one run |
| The model-checking stage of `dv/mutants/prove.py` has never run on a row | M020 was proved without it; M010 and M031 stay waived by inspection because their proofs did not finish |
| The formal proof of the slot scheduler's exactly-once delivery is not run | the property exists as SVA in the `lnt_nco` checker only |
| Line and branch coverage is not measured | planned with the block complete |
| CI takes longer than the 10-minute aim: a clean-clone run took 24 minutes on 8 cores with three long simulations running beside it, and its work is about 6,400 s of CPU, so at least about 13 minutes on an idle 8-core machine | the top-level simulator runs are about 2,500 s of it (the tests of a million core cycles or more already run in one simulator only), the Verilator builds about 720 and the mutants about 1,500, of which M015's psum_loss runs about 11 million core cycles |
| A symbol record does not appear in full_load at seed 1, and the record FIFO's peak occupancy is not visible, so the margin of review case R20 is shown only by RECFIFO_OVERFLOW at zero | no B1I bit completes in the 22-epoch run; the FIFO has no peak register |
| psum_loss reaches the partial-sum loss path only by holding lnt_dump's outputs from the testbench | the dump queue drops integrations rather than hold lnt_dump back, and the record path drops records rather than hold the queue, so no port stall reaches the FIFOs |
| STALE_DROP can count one at an ordinary loss of lock | the sequencer's last request as it leaves tracking carries the current generation, and if lnt_loop takes it only after the stop, it is an old-generation request |
| lnt_regs learns that a held code-SRAM write has had the port by reading CODE_STATUS over the register bus between host accesses | a dedicated signal from lnt_code_mem would be plainer |
| Detection at 35 dB-Hz from one 4 ms snapshot is not reliable, so acq_unit asserts detection at 45 dB-Hz and checks 35 dB-Hz bit for bit only; a LOOP_F_TICK change during a search and a cancel in the last cycles of a replay are not covered | the peak and the second peak are about equal at 35 dB-Hz in the model |
| The acquisition replica advances at most one hypothesis per group, so LOOP_F_TICK must stay below 429,496,730 (about twice the nominal rate) | the specified replay formula allows more |
| Clearing CTRL.TRACK_EN does not withdraw the acquisition requests of channels that are already stopped | the specification says it stops running and starting channels |
| The model chooses the FLL prompt of modes 2 and 5 per partial sum, while the RTL and the specification choose it per epoch from its first half | they differ only if the state changes between the two halves of an epoch, which no test reaches |
| The NCO words of each integration ride the slot stream, the partial-sum FIFOs and the dump pipeline, about 16,000 flop bits, and the NCO contexts sit in flops (about 1,300 um2 more than the mostly empty macros they replaced) | a 24-entry RAM written by `lnt_nco` at each dump and read by `lnt_dump` would save most of the first; the platform has no shallower register-file macro |
| Each engine's partial-sum FIFO is several thousand bits of flops, above the 4,096-bit line for flops | an 8-deep FIFO would leave a 128-row register-file macro mostly empty |
| A loop write landing in the cycle that a dump closes, and a B1I bit transition mid-integration in automatic operation, have no top-level test | the loop cannot be aimed at one cycle from the testbench, and the bit grid keeps automatic integrations on bit edges; bit_edge covers the transition in manual operation |
| ACQ_DONE is not part of irq_sources, and FIFO_OVERFLOW, CHIP_UNDERRUN and LATE_UPDATE are never raised at the top level | acq_host checks ACQ_DONE on the pin and its clear; the other three have no event the testbench can cause within specified operation |
