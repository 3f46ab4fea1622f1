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
| `lnt_top` | final flat ports. Units not built yet are tied off: their register windows answer SLVERR, their counters stay at zero, the AXI4 master is idle and the sample stream is drained every cycle |
| `lnt_nco`, `lnt_code_mem`, `lnt_corr`, `lnt_dump` | not in this build yet |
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
| `test` | the C++ model self-tests, then every test in `dv/tb/tests.txt` in the simulator and in Verilator, with assertions on, on fixed seeds |
| `elab` | synthesis lint of `lnt_top`: no latch, combinational loop, undriven or multiply driven net |
| `mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test |

`make sim-one TEST=axil SEED=3` runs one test in the simulator. Known failing
tests, if any, are listed with their reasons in `dv/known_issues.txt`; there
are none now.

## Measured results

| result | make target |
|---|---|
| 2 model self-tests and 8 top-level tests, each in both simulators: 18 passed, 0 failed | `make test` |
| synthesis lint of `lnt_top`: 0 errors, 0 warnings | `make elab` |
| 6 of 6 mutants of `lnt_smp_in` and `lnt_regs` killed | `make mutants` |
| lint clean, every waiver with a reason | `make lint` |

Coverage, formal proofs, full-size synthesis, layout and the performance
targets of the requirements are not run yet, because the units they need are
not built.
