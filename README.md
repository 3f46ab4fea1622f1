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
| `lnt_nco` | built and tested at the top level: slot scheduler (10-cycle round, 3 engines of 8 slots), carrier and code NCOs with dither and noise PRBS, shadow registers applied at the dump, slews, channel start, stop and restart with generations, epoch latch banks |
| `lnt_code_mem` | built, tested at the top level and by its own unit testbench: code and secondary SRAMs (behavioral models), code tables, 72 prefetch buffers, SRAM port arbitration, acquisition and secondary chip ports |
| `lnt_corr` | built and tested at the top level: three engines of nine complex correlators, 32-phase carrier tables, partial-sum FIFOs |
| `lnt_dump` | built and tested at the top level: secondary-code wipe-off, integration of N epochs on the NCO's last flag, FLL cross and dot sums, B1I and B1C data symbols, dump queue |
| `lnt_top` | final flat ports. Units not built yet are tied off: their register windows answer SLVERR, their counters stay at zero, the AXI4 master is idle, and completed integrations and symbols are drained (the testbench watches them) |
| `lnt_disc`, `lnt_loop`, `lnt_chan_seq`, `lnt_meas`, `lnt_acq`, `lnt_dma` | not built yet (specified) |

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
| `dv/model/` | C++ transaction-level model: seeded codes, composite B1 synthesizer, front-end quantizer, sample-path model, and the bit-exact integer model of the correlator path (NCOs, replicas, correlators, integration, symbols, epoch latch) |
| `dv/tb/` | top-level testbench (thin SystemVerilog driver, C++ test sequencing over DPI-C), test list `dv/tb/tests.txt` |
| `dv/unit/` | unit testbenches of the hardest units (now `lnt_code_mem`) |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its draw and run scripts |
| `doc/` | specification, architecture, design review table, test plan |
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

`make sim-one TEST=axil SEED=3` runs one test in the simulator. Known failing
tests, if any, are listed with their reasons in `dv/known_issues.txt`; there
are none now.

## Measured results

| result | make target |
|---|---|
| 2 model self-tests, 19 top-level tests in both simulators and 1 unit testbench in both simulators: 42 passed, 0 failed | `make test` |
| synthesis lint of `lnt_top`: 0 errors, 28 warnings (reads past the end of 24-entry channel arrays, listed below) | `make elab` |
| 18 mutants of the six built units: 16 killed, 2 survivors waived with their reasons in the table (M010 equivalent by inspection, M015 on the partial-sum loss path, which no test reaches yet) | `make mutants` |
| lint clean, every waiver with a reason | `make lint` |

Coverage, formal proofs, full-size synthesis, layout and the performance
targets of the requirements are not run yet, because the units they need are
not built.

## Known issues

| issue | reason |
|---|---|
| Units not built: `lnt_disc`, `lnt_loop`, `lnt_chan_seq`, `lnt_meas`, `lnt_acq`, `lnt_dma` | later work; the targets of the requirements and the closed-loop tests wait for them |
| The formal proof of the slot scheduler's exactly-once delivery is not run | the property exists as SVA in the `lnt_nco` checker only |
| Line and branch coverage is not measured | the coverage target comes once every unit runs at the top level |
| Residual carrier-table bias at 0 Hz apparent Doppler of up to about 0.03 cycle | the model shows that the specified dither only interpolates between neighbouring table entries; the closed-loop measurement waits for the loops |
| The slew-rate limit of `lnt_nco` uses the reset value of `LOOP_F_TICK` | the register lives in `lnt_loop`, which is not built |
| The host access limit of 64 cycles can be exceeded when every channel restarts at once | prefetch refills keep absolute priority on the code SRAM port, and up to 144 can be queued |
| `CODE_STATUS.HOST_WAITING` never reads 1 | host accesses run one at a time, so none waits when the status is read |
| The acquisition chip port reads the live code table | the specification says a search reads its entry when it begins; `lnt_acq` is not built |
| Synthesis lint warns about reads past the end of 24-entry arrays in `lnt_dump` | channel indices come from partial-sum tags and never exceed 23, but the index width allows it |
| The loop's shadow port, LATE_UPDATE, the sequencer's limits on N and the epoch-latch read handshake have no shipped test | they are reachable only once `lnt_loop`, `lnt_chan_seq` and `lnt_meas` exist, or from an NCO unit bench that is planned |
| Two test hooks force signals inside `lnt_top`: the latch-bank read port (tied off while `lnt_meas` is missing) and `seqctl.pilot_confirmed` in n7_wrap | the units that drive them are not built; the hooks go when they land |
| A CI run from a clean clone takes about 12 minutes on 8 cores, over the 10-minute aim, and will take longer on 2 cores | the correlator-path tests run 5 ms of signal through all 24 channels in both simulators |
| The partial-sum loss path of `lnt_corr` (PSUM_OVERFLOW, LOST flags) has no test, and mutant M015 there survives under a waiver | the top level cannot stall `lnt_dump` until the record formatter and `lnt_disc` exist |
| Each engine's partial-sum FIFO is 4,152 bits of flops, above the 4,096-bit line for flops | an 8-deep FIFO would leave a 128-row register-file macro mostly empty |
| The code, secondary and dump-state memories use the behavioral RAM models | the mapping of the wrappers to the ASAP7 macros comes with synthesis |
