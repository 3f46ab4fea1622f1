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
| `lnt_regs` | built and tested at the top level: AXI4-Lite slave, register bus to the unit windows, global registers, interrupts, loss counters, per-channel configuration with the refused values of the specification |
| `lnt_nco` | built and tested at the top level: slot scheduler (10-cycle round, 3 engines of 8 slots), carrier and code NCOs with dither and noise PRBS, contexts in a 1R1W RAM per lane, shadow registers applied at the dump, slews, host and handoff starts, stop and restart with generations, epoch latch banks, the NCO words and delay residual of each integration |
| `lnt_code_mem` | built, tested at the top level and by its own unit testbench: code and secondary SRAMs, code tables, 72 prefetch buffers, SRAM port arbitration with a bounded host wait, acquisition and secondary chip ports |
| `lnt_corr` | built and tested at the top level: three engines of nine complex correlators, 32-entry carrier table chosen for its two-step dither, partial-sum FIFOs |
| `lnt_dump` | built and tested at the top level: secondary-code wipe-off, integration of N epochs on the NCO's last flag, FLL cross and dot sums over early, prompt and late, B1I and B1C data symbols, dump queue with its fork to the discriminators and the dump records |
| `lnt_disc` | built, tested by the loop-path and FLL testbenches and at the top level: one pipelined CORDIC, every discriminator of the specification including the one-epoch FLL, C/N0 and lock metrics, 16 cycles per record |
| `lnt_chan_seq` | built, tested by its own unit testbench, the loop-path testbench and at the top level: every state (HANDOFF, PULL_IN with its frequency-pull phase, PLL_LOCK, SC_ENABLE, AMBIGUITY, COHERENT, FALLBACK, REACQ), B1I NH bit sync, pilot polarity, commands, events, acquisition requests and the handoff arithmetic |
| `lnt_loop` | built, tested by the loop-path testbench (words bit-exact to the integer reference in all modes) and at the top level: microcoded FLL-aided PLL, DLL, subcarrier branch, FREQ, PULLIN, LOCK and COHERENT profiles, rounds of pull-in code correction, the word formation of the five modes, 47 to 50 cycles per update |
| `lnt_meas` | built and tested at the top level: latch-bank copy, combined delay, measurement records |
| `lnt_dma` | built and tested at the top level: record formatter, 1,024-word record FIFO, measurement and symbol rings, AXI4 write bursts, write errors, full rings |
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
| `syn/` | synthesis constraints and settings, the macro view of the RAM wrappers, simulation models of the macros and the check of the macro view |
| `doc/` | specification, architecture, unit documents, design review table, test plan |
| `lint/` | lint waivers, each with its reason |
| `tools/` | the command lines of the team's simulator and synthesis tools, their versions, and which tool runs each step |

## Running

The test command, which CI runs through `.ci/run`:

```
make -k lint test elab mutants
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the synthesizable build (flop and macro views of the RAMs) and on the simulation build |
| `test` | the C++ model self-tests, every test in `dv/tb/tests.txt` and every unit testbench, with assertions on, on fixed seeds. Tests and benches run in both simulators, except those marked `one` in the list and `acq_unit`, which run in one simulator only, because each takes Verilator several minutes |
| `elab` | synthesis lint of `lnt_top`: no latch, combinational loop, undriven or multiply driven net |
| `mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test |
| `test-full` | every test and bench of `test`, each in both simulators |
| `test-long` | the tests marked `long` in `dv/tb/tests.txt`, in both simulators: the closed-loop runs to lock and the top-level acquisition runs, tens of millions of core cycles each, outside CI |
| `target3`, `target4` | targets 3 and 4 of the requirements on the loop-path testbench, outside CI |
| `carrier-study` | the carrier table's parked bias and the 0 Hz rows of target 3 through the bit-exact correlators, outside CI |
| `synth` | full-size synthesis of `lnt_top` for ASAP7 at the slow corner, 400 MHz core and 40 MHz sample clocks, with the RAM wrappers mapped to the fakeram7 and fakeregfile macros; summary in `build/synth/summary.txt` (commands in `tools/`) |
| `ram-views` | the macro view of the RAM wrappers against their flop model, in both simulators |

`make sim-one TEST=axil SEED=3` runs one test in the simulator. Known failing
tests are listed with their reasons in `dv/known_issues.txt`; they still run
and are reported as known issues without failing `make test`.

## Measured results

| result | make target |
|---|---|
| 6 model self-tests, 29 top-level tests (19 of them in the simulator only) and 7 unit testbenches (acq_unit in Verilator only): 56 passed, 0 failed, 2 known (pullin_unit in both simulators) | `make test` |
| loop_b1c_lock (one B1C pilot channel to PLL lock, every record bit-exact) passes in the simulator; loop_stall (the same with AXI stalls of up to 800 cycles) passed before this round's changes and was not rerun; joint_coherent (mode 5 from a host start to COHERENT 63 epochs after the start, combined delay valid and within 0.143 T_s of the signal), joint_b1i_legacy (mode 1 to PLL lock and NH bit sync) and joint_bpsk_bit_sync (mode 2 bit sync at a random B1I carrier phase) pass; joint_b1c_data_wrap (pilot confirmed in closed loop, N = 7 across the frame wrap, symbols matched) and joint_bpsk_like passed with the earlier 20-epoch pull-in dwell and were not rerun; joint_b1i_loss fails (known issues below); each run is 15 to 63 million core cycles, up to about 28 minutes in the simulator | `make test-long` |
| loop path: 24 records presented in the same cycle are all committed within 1,207 core cycles (the limit is 10,000); lnt_disc takes 16 cycles per record and lnt_loop 47 to 50 | `make test` (loop_unit) |
| target 4 (at least 95% of 200 trials in coherent lock within 400 epochs from 500 Hz and half a tick at 40 dB-Hz): mode 3 183 of 200 (91.5%, median 190 epochs), mode 5 57 of 200 reach COHERENT (28.5%); the floating-point model 182 and 55. 44 of 50 in pullin_unit (mode 3) | `make target4`, `make test` (pullin_unit) |
| target 3 (range jitter within 10% of the floating-point model): RTL to model RMS ratio 0.98 to 1.01 at 40 and 50 dB-Hz for 1, 5 and 20 ms and at 30 dB-Hz for 5 and 20 ms; at 30 dB-Hz and 1 ms both lose the subcarrier chip. The right subcarrier chip in 10,000 of 10,000 epochs at 45 dB-Hz (target 99.9%) | `make target3` |
| target 3 at 0 Hz apparent B1C Doppler through the bit-exact correlators, against an exact wipe-off: RMS ratio 1.03 at 40 dB-Hz and 1 ms, 1.07 at 5 ms, 1.10 at 20 ms, 1.36 at 50 dB-Hz and 1 ms (target 1.10); parked-carrier bias at most 0.002 cycle (0.027 with the previous table) | `make carrier-study` |
| acquisition: every host and sequencer result of acq_unit bit-exact to the model and within 0.3 tick and 250 Hz of the truth; one bin and pass take 32,038 to 32,332 cycles, so a full plus or minus 50 kHz search of 201 bins takes 0.134 s for B1I (8 passes) and 1.29 s for B1C (80 passes) at 400 MHz | `make test` (acq_unit) |
| acquisition at the top level: host searches bit-exact to the model with the refusal counters, ACQ_DONE and the interrupt (acq_host); a B1C search beside 24 joint-mode channels with every loss and overflow counter at zero (acq_load); one B1I bin of 8 passes takes 256,118 cycles and one B1C bin of 80 passes 2,560,408, so a full plus or minus 50 kHz search of 201 bins takes 0.133 s for B1I and 1.29 s for B1C (acq_time); search, handoff and PLL lock for one B1I and one B1C channel started by ACQUIRE, handoffs 204 Hz and 39 Hz off (acq_acquire_lock) | `make test` (acq_host, acq_load), `make test-long` (acq_time, acq_acquire_lock) |
| full-size synthesis at the ASAP7 slow corner: 792,321 cells (190,774 registers, 38 fakeram7_2048x39, 98 fakeregfile_128x64), 270,290 um2 (standard cells 115,875 um2); clk_core misses 400 MHz by 604 ps at ideal clocks (618 failing endpoints) and by 38 ps by the layout estimate; clk_smp meets with 2,295 ps to spare; 200 s | `make synth` |
| synthesis lint of `lnt_top`: 0 errors, 0 warnings | `make elab` |
| 30 mutant rows over all twelve units, all in CI: 26 killed, M020 proved equivalent, 3 survivors waived with their reasons in the table (M010 and M031 equivalent by inspection, M015 on the partial-sum loss path) | `make mutants` |
| M020 proved equivalent to the unchanged RTL, from reset, with the Yosys equivalence passes | `make mutants-prove` |
| lint clean on both RAM views, every waiver with a reason | `make lint` |
| the macro view of the RAM wrappers matches the flop model on random traffic in both simulators | `make ram-views` |

Coverage, formal proofs and layout are not run yet.

## Known issues

| issue | reason |
|---|---|
| Target 4 is not met: 91.5% in mode 3 and 28.5% in mode 5 against 95% (`make target4`, `pullin_unit` and `target4_unit` in `dv/known_issues.txt`) | Two loop structures have been tried. The present one (frequency-pull phase, FLL over early, prompt and late, one-epoch FLL, two code corrections) misses in mode 3 by PLLs that lock too late to hold SEQ_DWELL_PLL epochs in time. In mode 5 the PLL re-locks on P_C at PLL_LOCK, SC_LOCKED needs about 50 epochs, and the code error left by pull-in is above T_s/4 for AMBIGUITY. The floating-point model misses the same trials |
| Target 3 is not met in two rows: at 30 dB-Hz and 1 ms the channel loses the subcarrier chip (the floating-point model too), and at 0 Hz apparent Doppler and 50 dB-Hz the carrier table's residual bias gives a ratio of 1.36 | the first needs a profile designed for 30 dB-Hz; the second about 0.0005 cycle of table bias, which no 3-bit table with a uniform dither reached |
| joint_b1i_loss keeps SC_LOCKED and COHERENT after a 35 dB drop of B1I power, so fallback by a real loss of B1I power is not shown; joint_fallback's rerun with the longer pull-in dwell had not ended when this was written | the subcarrier lock metric of the drop is expected near 0.24 against a 0.6 threshold; not traced yet |
| The core clock misses 400 MHz by 604 ps at ideal clocks (38 ps by the layout estimate) | the worst paths are the one-epoch FLL products in lnt_disc (operand select before a 15 x 15 product), the NCO lane's read-known and macro row select after the context RAM move, the lnt_loop MAC operand fan-out, the CORDIC sign fan-out, and the sequencer's update stage; the DMA, sample-conditioning, sequencer product and peak-test paths were re-pipelined this round |
| Each lane's NCO contexts (8 x 687 bits) map to 11 fakeregfile_128x64 macros that use 8 of their 128 rows | the array is over the 4,096-bit flop line; two arrays under it, or a shallower macro, would save area |
| Synthesis slack varies by up to about 250 ps between runs of unchanged logic | a path with under about 150 ps of slack cannot be called safe from one run |
| The model-checking stage of `dv/mutants/prove.py` has never run on a row | M020 was proved without it; M010 and M031 stay waived by inspection because their proofs did not finish |
| The formal proof of the slot scheduler's exactly-once delivery is not run | the property exists as SVA in the `lnt_nco` checker only |
| Line and branch coverage is not measured | planned with the block complete |
| A CI run from a clean clone took 28 minutes on 8 cores with four long simulations running beside it, over the 10-minute aim | make test runs 58 results and builds the top level and seven unit benches in Verilator, and the 30 mutant rows rerun a test each; the tests of a million core cycles or more already run in one simulator only |
| `CODE_STATUS.HOST_WAITING` never reads 1 | host accesses run one at a time, so none waits when the status is read |
| acq_reacq fails: a mode 1 channel handed off again after an outage pulls in but never declares PLL lock, its word drifting about 0.5 Hz per epoch; acq_reacq_all (all 24 channels lose lock and are reacquired) was run once with too short a pull-in dwell and has not been rerun | the mode tests lost lock the same way with a pull-in dwell too short for their 40 Hz pull-in PLL, which acq_reacq's 70 epochs should not be; not traced yet. The second takes about 116 million core cycles |
| Detection at 35 dB-Hz from one 4 ms snapshot is not reliable, so acq_unit asserts detection at 45 dB-Hz and checks 35 dB-Hz bit for bit only; a LOOP_F_TICK change during a search and a cancel in the last cycles of a replay are not covered | the peak and the second peak are about equal at 35 dB-Hz in the model |
| The acquisition replica advances at most one hypothesis per group, so LOOP_F_TICK must stay below 429,496,730 (about twice the nominal rate) | the specified replay formula allows more |
| An epoch flag that reaches `lnt_nco` while its latch banks are still being filled or copied is ignored without a MEAS_OVERRUN count | the latch banks do not report it to `lnt_meas`; epochs at least 1,000 samples apart never meet it |
| A host NCO_START STOP on a channel that is already stopped does not cancel a pending acquisition request | the sequencer sees only run-state changes of `lnt_nco`; the STOP command does cancel it |
| An update that the sequencer marks as not committed because its generation is old is dropped by `lnt_loop` without a STALE_DROP count when it reaches the loop before the restart has rewritten the channel's state | only the sequencer can tell, and it has no counter output |
| The model chooses the FLL prompt of modes 2 and 5 per partial sum, while the RTL and the specification choose it per epoch from its first half | they differ only if the state changes between the two halves of an epoch, which no test reaches |
| `lnt_nco_start` compares the start sample with the next index without allowing for the 2^48 wrap of the sample index | the index wraps after about 81 days at 40 Msps |
| The NCO words of each integration ride the slot stream, the partial-sum FIFOs and the dump pipeline, about 16,000 flop bits | a 24-entry RAM written by `lnt_nco` at each dump and read by `lnt_dump` at the closing partial sum would save most of them |
| Each engine's partial-sum FIFO is several thousand bits of flops, above the 4,096-bit line for flops | an 8-deep FIFO would leave a 128-row register-file macro mostly empty |
| The partial-sum loss path of `lnt_corr` (PSUM_OVERFLOW, LOST flags) has no test, and mutant M015 there survives under a waiver | no top-level test stalls `lnt_dump` long enough yet |
| A loop write landing in the cycle that a dump closes, and a B1I bit transition mid-integration in automatic operation, have no top-level test | the loop cannot be aimed at one cycle from the testbench, and the bit grid keeps automatic integrations on bit edges; bit_edge covers the transition in manual operation |
