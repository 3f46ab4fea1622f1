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

| part | state |
|---|---|
| `lnt_smp_in` | built and tested at the top level: async FIFO with the reset flush handshake, 2 to 8-bit two's-complement and sign-magnitude conversion, DC-offset removal, pulse blanking with hold, magnitude histogram, sample index, measurement-epoch flag, time mark |
| `lnt_regs` | built and tested at the top level: AXI4-Lite slave, register bus to the unit windows, global registers, interrupts, loss counters, per-channel configuration with the refused values of the specification |
| `lnt_nco` | built and tested at the top level: slot scheduler (10-cycle round, 3 engines of 8 slots), carrier and code NCOs with dither and noise PRBS, shadow registers applied at the dump, slews, channel start, stop and restart with generations, epoch latch banks, the NCO words of each integration for the loops and the dump records |
| `lnt_code_mem` | built, tested at the top level and by its own unit testbench: code and secondary SRAMs (behavioral models), code tables, 72 prefetch buffers, SRAM port arbitration, acquisition and secondary chip ports |
| `lnt_corr` | built and tested at the top level: three engines of nine complex correlators, 32-phase carrier tables, partial-sum FIFOs |
| `lnt_dump` | built and tested at the top level: secondary-code wipe-off, integration of N epochs on the NCO's last flag, FLL cross and dot sums, B1I and B1C data symbols, dump queue with its fork to the discriminators and the dump records |
| `lnt_disc` | built, tested by the loop-path testbench and at the top level: one pipelined CORDIC, every discriminator of the specification, C/N0 and lock metrics, 16 cycles per record |
| `lnt_chan_seq` | built, tested by the loop-path testbench and at the top level: HANDOFF, PULL_IN, PLL_LOCK and REACQ, dwell and loss counting, B1I NH bit sync, pilot polarity, commands and channel events. SC_ENABLE, AMBIGUITY, COHERENT and FALLBACK have their encoding and registers only |
| `lnt_loop` | built, tested by the loop-path testbench (words bit-exact to the integer reference in all modes) and at the top level: microcoded FLL-aided PLL, DLL, subcarrier branch, pull-in code correction and the word formation of the five modes, 47 to 50 cycles per update |
| `lnt_meas` | built and tested at the top level: latch-bank copy, combined delay, measurement records |
| `lnt_dma` | built and tested at the top level: record formatter, 1,024-word record FIFO, measurement and symbol rings, AXI4 write bursts, write errors, full rings |
| `lnt_top` | final flat ports; only the acquisition engine is tied off (its register window answers SLVERR) |
| `lnt_acq` | not built yet (specified) |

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
| `dv/model/` | C++ transaction-level model: seeded codes, composite B1 synthesizer, front-end quantizer, sample-path model, the bit-exact integer model of the correlator path (NCOs, replicas, correlators, integration, symbols, epoch latch), the loop models (correlator outputs, discriminator reference, integer and floating-point loops, sequencer reference) and the record formatter |
| `dv/tb/` | top-level testbench (thin SystemVerilog driver, C++ test sequencing over DPI-C, AXI4 memory model with stalls and error responses), test list `dv/tb/tests.txt` |
| `dv/unit/` | unit testbenches of the hardest parts: `lnt_code_mem`, and the loop path (`lnt_disc`, `lnt_chan_seq` and `lnt_loop` in closed loop with model correlator outputs) |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its draw and run scripts |
| `doc/` | specification, architecture, unit documents of the loop path, measurements and DMA, design review table, test plan |
| `lint/` | lint waivers, each with its reason |
| `tools/` | the command lines of the team's simulator and synthesis tools, their versions, and which tool runs each step |

## Running

The test command, which CI runs through `.ci/run`:

```
make -k lint test elab mutants
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the synthesizable build and on the simulation build |
| `test` | the C++ model self-tests, then every test in `dv/tb/tests.txt` and every unit testbench in the simulator and in Verilator, with assertions on, on fixed seeds |
| `elab` | synthesis lint of `lnt_top`: no latch, combinational loop, undriven or multiply driven net |
| `mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test |
| `test-long` | the tests marked `long` in `dv/tb/tests.txt`, in both simulators: the closed-loop runs to PLL lock, which take tens of millions of core cycles and run outside CI |

`make sim-one TEST=axil SEED=3` runs one test in the simulator. Known failing
tests are listed with their reasons in `dv/known_issues.txt`; they still run
and are reported as known issues without failing `make test`.

## Measured results

| result | make target |
|---|---|
| 4 model self-tests, 23 top-level tests and 3 unit testbenches, the tests and benches in both simulators: 54 passed, 0 failed, 2 known (pullin_unit in both simulators) | `make test` |
| loop_b1c_lock (one B1C pilot channel handed off at +200 Hz and a quarter tick at 60 dB-Hz, PLL lock declared about 86 epochs after the start, every dump and measurement record bit-exact, LATE_UPDATE and every loss counter 0) and loop_stall (the same at -200 Hz with AXI stalls of up to 800 cycles): both passed in the simulator, 34.9 million core cycles each, about 16 and 19 minutes. Not run in Verilator, where each would take about 45 minutes | `make test-long` |
| loop path: 24 records presented in the same cycle are all committed within 1,207 core cycles (the limit is 10,000); lnt_disc takes 16 cycles per record and lnt_loop 47 to 50 | `make test` (loop_unit) |
| pull-in from 500 Hz and half a tick, 50 trials: 49 of 50 declare PLL lock within 400 epochs at 60 dB-Hz, 2 of 50 at 40 dB-Hz (target 4 asks for 95%) | `make test` (loop_unit, pullin_unit) |
| synthesis lint of `lnt_top`: 0 errors, 0 warnings | `make elab` |
| 28 mutant rows, 26 of them in CI (ten units): 22 killed, 2 proved equivalent (M020, M024), 2 survivors waived with their reasons in the table (M010 equivalent by inspection, M015 on the partial-sum loss path) | `make mutants` |
| M020 and M024 proved equivalent to the unchanged RTL, from reset, with the Yosys equivalence passes | `make mutants-prove` |
| lint clean, every waiver with a reason | `make lint` |

Coverage, formal proofs, full-size synthesis and layout are not run yet. Of the
performance targets of the requirements, only the pull-in part of target 4 has
a harness so far, and it misses (below).

## Known issues

| issue | reason |
|---|---|
| The acquisition engine `lnt_acq` is not built | later work; reacquisition requests stay pending (REQ_PENDING) |
| The subcarrier states SC_ENABLE, AMBIGUITY, COHERENT and FALLBACK have no logic yet, so joint mode stays in PLL_LOCK and the combined delay is never marked valid | later work, with the coherent subcarrier branch |
| Target 4 is not met by the specified loops: from 500 Hz and half a tick at 40 dB-Hz only 2 of 50 trials declare PLL lock within 400 epochs (`pullin_unit`, listed in `dv/known_issues.txt`; the floating-point loop model gets 1 of 50). At 60 dB-Hz 49 of 50 lock (`loop_unit`) | the FLL from half-epoch prompt sums is too noisy at 40 dB-Hz to bring the frequency within the PLL's reach in time, and a half-tick code error costs the pilot prompt 12 dB until the code correction. A model study reached 94% with an FLL over early, prompt and late, a one-epoch FLL discriminator and a two-phase pull-in; that is a change of lnt_dump, lnt_disc, lnt_chan_seq and lnt_loop still to be made |
| The mutants of `lnt_loop` (M021, M022) do not run in CI | M022, on the subcarrier input of `lnt_loop`, survives because no state closes the subcarrier branch yet; it needs a test once the subcarrier states exist, and the table allows no further waiver |
| The model-checking stage of `dv/mutants/prove.py` (k-induction and PDR from reset, for points the equivalence passes leave open) has never run on a row | M020 and M024 were proved without it, and M010 stays waived by inspection because its proof did not finish in 50 minutes |
| A CI run from a clean clone takes about 18 minutes on 8 cores, over the 10-minute aim, and will take longer on 2 cores | the top-level tests of the correlator path, the closed loop and DMA run millions of core cycles each in both simulators, and Verilator runs this design at about 10,000 to 13,000 core cycles per second |
| The formal proof of the slot scheduler's exactly-once delivery is not run | the property exists as SVA in the `lnt_nco` checker only |
| Line and branch coverage is not measured | the coverage target comes once every unit runs at the top level |
| Residual carrier-table bias at 0 Hz apparent Doppler of up to about 0.03 cycle | the model shows that the specified dither only interpolates between neighbouring table entries |
| The host access limit of 64 cycles can be exceeded when every channel restarts at once | prefetch refills keep absolute priority on the code SRAM port, and up to 144 can be queued |
| `CODE_STATUS.HOST_WAITING` never reads 1 | host accesses run one at a time, so none waits when the status is read |
| The acquisition chip port reads the live code table | the specification says a search reads its entry when it begins; `lnt_acq` is not built |
| An epoch flag that reaches `lnt_nco` while its latch banks are still being filled or copied is ignored without a MEAS_OVERRUN count | the latch banks do not report it to `lnt_meas`; epochs at least 1,000 samples apart never meet it |
| A host NCO_START STOP on a channel that is already stopped does not cancel a pending acquisition request | the sequencer sees only run-state changes of `lnt_nco`; it matters once `lnt_acq` exists |
| An update that the sequencer marks as not committed because its generation is old is dropped by `lnt_loop` without a STALE_DROP count when it reaches the loop before the restart has rewritten the channel's state | only the sequencer can tell, and it has no counter output |
| A test hook in n7_wrap forces `seqctl.pilot_confirmed` inside `lnt_top` | the real sequencer confirms the pilot only in closed loop, while the correlator-path tests run their channels in manual operation on host-set words |
| The NCO words of each integration ride the slot stream, the partial-sum FIFOs and the dump pipeline, about 16,000 flop bits | a 24-entry RAM written by `lnt_nco` at each dump and read by `lnt_dump` at the closing partial sum would save most of them |
| Each engine's partial-sum FIFO is several thousand bits of flops, above the 4,096-bit line for flops | an 8-deep FIFO would leave a 128-row register-file macro mostly empty |
| The partial-sum loss path of `lnt_corr` (PSUM_OVERFLOW, LOST flags) has no test, and mutant M015 there survives under a waiver | no top-level test stalls `lnt_dump` long enough yet |
| The RAM wrappers use behavioral models everywhere | the mapping of the wrappers to the ASAP7 macros comes with synthesis |
