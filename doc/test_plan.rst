=========
Test plan
=========

We verify Lenticular-GNSS against one C++ transaction-level model, written from
the specification without reference to the RTL. Every expected value in a test
comes from that model or from an independent calculation, never from the
design. Where the model and the RTL disagree, the specification decides which
one is fixed.

Every unit except the acquisition engine is built, and the tests of the sample
path, the register block, the correlator path, the loop path, measurements and
DMA exist. Everything else below is planned and is marked so.


Reference model
===============

The model is a C++17 library that the testbench calls through DPI-C and that
the loop tests drive directly. It draws every random number from its own seeded
generator (xoshiro256** with Box-Muller for Gaussian noise) and uses its own
phase functions, so a seed gives the same samples and results on every
machine.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Part
     - What it models
     - Status
   * - Codes
     - Random B1I ranging codes (2046 chips), B1C data and pilot codes (10230
       chips), pilot secondary codes (1800 chips), data bits and symbols, the
       standard 20-chip NH code, and the packing of chips into 32-bit code
       memory words
     - Exists
   * - Signal synthesizer
     - The composite B1 signal at 40 Msps complex zero-IF: B1I as BPSK(2) at
       -14.322 MHz with NH and data, B1C data and pilot with the power split of
       the architecture, Doppler with rate and acceleration, code Doppler
       from the frequency plan, and white Gaussian noise at a given C/N0
     - Exists
   * - Front-end quantizer
     - 2 to 8 bits in two's complement or sign-magnitude, gain, DC offset,
       pulse bursts, and the raw port values including the unused upper bits
     - Exists
   * - Sample path
     - lnt_smp_in on the core side: conversion, histogram windows, DC
       removal, blanking with hold, sample index, gap and epoch flags, and
       its register window
     - Exists
   * - NCO and correlators
     - Integer arithmetic of the three NCOs, the carrier tables with dither,
       replica derivation, E, P and L spacing, the noise PRBS, the nine
       correlators and the half-epoch partial sums, bit for bit
     - Exists
   * - Dump
     - Integration over N epochs on the closing flag, secondary-code wipe-off,
       FLL half-sums, symbol sums, epoch latch
     - Exists
   * - Loop model
     - Discriminators, loop filters, NCO word formation and the channel
       sequencer in floating point, with the one-integration transport delay
       of the design
     - Planned
   * - Correlator output generator
     - Correlator values of one integration computed from the true signal
       state and the replica state, with correctly correlated Gaussian noise,
       for the loop tests
     - Planned
   * - Measurements
     - Latched NCO state, combined delay with the frame wrap, record
       contents
     - Planned
   * - Acquisition
     - Mixer, decimation, requantization, search over the grid, non-coherent
       sums, peak list and ratio test, bit for bit
     - Planned
   * - DMA
     - Record formats and ring behaviour
     - Planned

The model carries its own self-test. It checks the synthesizer's component
powers, the B1I frequency and the noise level, compares conversion results with
hand-worked values, exercises the DC removal, blanking and histogram rules, and
prints its pass and fail counts.


Testbench
=========

The top-level testbench (lnt_tb) wraps lnt_top. Its sequencing lives in C++:
each test is a host program that includes the register header, so every
register address in a test comes from the header that software uses. The
SystemVerilog side is a thin cycle-level driver with no sequencing of its own.

* On each clk_smp edge it calls an imported DPI-C function for the next raw
  smp_i, smp_q and meas_epoch values, which come from the synthesizer and
  quantizer.
* On each clk_core cycle it asks the host program for the next AXI4-Lite
  operation (write, read, idle or wait), drives it with the valid delays and
  ready backpressure that the C++ side draws, and hands back responses and read
  data.
* It passes every sample that leaves the sample path, and the irq and
  time_mark outputs, to the C++ side for comparison with the model.

The test is chosen with +test=NAME and seeded with +seed=N. All randomness is
drawn in C++ from that seed. A mismatch raises $error, a test ends with a PASS
or FAIL line and $finish, and a cycle watchdog ends a hung test with $fatal.
clk_core runs at 400 MHz and clk_smp at exactly a tenth of it on average, with
a slowly wandering phase. The bench makes no use of the DUT's initial values.

Only imported DPI-C functions are used, with no exported time-consuming tasks,
so the same bench runs in the team simulator and in Verilator. Verilator also
gives line and branch coverage. The project's tool notes say which simulator
runs each step.

Assertions live in checker modules under rtl/chk that are bound to the RTL for
simulation. They check handshakes, FIFOs and the invariants below, and they
are written without the sequence operators or, within and [->N], which
Verilator does not check.

Unit testbenches
----------------

Only the hardest units get a bench of their own. The code memory bench
(code_mem_unit) and the loop bench (loop_unit, pullin_unit) exist, and the
others are planned.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bench
     - Contents
   * - Code memory bench (code_mem_unit)
     - lnt_code_mem alone: host access to both SRAMs and tables, chips of a
       slot stream that walks the code at several rates and wraps at the code
       end, refill priority under acquisition load, underruns on a jump, and
       the start fill, against chips the bench computes from the codes it wrote
   * - NCO bench
     - lnt_nco driven cycle by cycle, so that loop shadow writes, LATE_UPDATE,
       the sequencer's limits on N and the latch read handshake can be reached
       before lnt_loop, lnt_chan_seq and lnt_meas exist
   * - Acquisition bench
     - lnt_acq with a model of the code memory port, fed from the synthesizer
   * - Loop bench (loop_unit, pullin_unit)
     - lnt_disc, lnt_chan_seq and lnt_loop, fed with model correlator outputs
       in closed loop through a model NCO with the specified update timing.
       loop_unit checks the discriminators against a double-precision
       reference, every committed word bit for bit against the integer loop
       reference in all modes, the sequencer states, commands, events, bit
       sync and pilot polarity, 24 records through disc and loop within
       10,000 cycles, and 50 pull-in trials at 60 dB-Hz. pullin_unit runs the
       requirement's 50 trials at 40 dB-Hz from 500 Hz and half a tick, with
       the floating-point model beside the RTL on the same noise


Tests
=====

Sample path and registers
-------------------------

These tests exist and are listed in the testbench's test list.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - smp_format
     - The sample path bit for bit against the model for every width from 2
       to 8 bits in both formats, with DC removal and blanking off, including
       the sample that carries the epoch flag
   * - smp_dc_blank_hist
     - DC removal at several shifts, blanking with threshold and hold on pulse
       bursts, the histogram bank, HIST_SEQ and the HIST_READY interrupt, all
       against the model
   * - smp_drift
     - A long run with drifting clock phase. Every sample is delivered once
       and in order, and FIFO_OVERFLOW and SAMPLE_GAP stay at zero
   * - reset_smp
     - A sample-domain reset alone in mid-traffic. The gap is counted once
       and flagged on the first sample after the flush, and an access in the
       first cycle after the reset ends works
   * - reset_core
     - A core reset alone in mid-traffic. AXI4-Lite ready stays low during
       reset, the sample index restarts at zero, no gap is counted, and an
       access in the first cycle after the reset ends works
   * - axil
     - Every register of the global, channel configuration and sample
       windows: reset values, read and write, write-one-to-clear, counter
       clear, and the SLVERR cases (unmapped, unaligned, partial strobes,
       read-only, refused values such as mode 6 or 7, N out of range, N = 8
       in a B1I data mode, spacing 0 and over the limits including a B1C
       spacing of 9). Also the REG_REFUSED counter, a write and a read in the
       same cycle, random backpressure on B and R, and irq against IRQ_ENABLE
   * - tmark
     - The time mark at a programmed sample count, its interrupt, BUSY and
       ARMED, and refusal of ARM while BUSY
   * - random_init
     - A short sample-path run started from random initial state in every
       register of the design

As units land, reset_smp and reset_core are extended to run with channels
tracking and DMA busy.

Correlator path
---------------

These tests exist. Each compares every integration, symbol and latched state
of the channels it runs with the model, bit for bit, and checks the loss
counters at the end.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - corr_all_modes
     - All 24 channels in the five modes, host-programmed NCO words, random
       codes loaded through the register window, a composite signal with
       several satellites and noise, over more than 5 ms
   * - shadow_timing
     - Host commits with N = 5 and N = 20, swept from 80 cycles before to 60
       cycles after the dump round. The model checks the dump at which each
       word takes effect (R2)
   * - torn_update
     - A five-field host update whose writes straddle a dump, or whose commit
       meets it, applies whole or not at all (R12)
   * - epoch_coincide
     - A code epoch, a half-epoch and the measurement epoch in one sample, and
       the latched state of every channel for that sample (R1)
   * - slew
     - Positive and negative slews across an epoch, and a running slew
       replaced, with epoch counts and dumps against the model (R3)
   * - restart
     - A restart at every slot position of one engine while the other slots
       carry traffic, with a stale host commit and an old partial sum in
       flight (R4, R5, S3)
   * - start_all_engine
     - All eight slots of one engine start together, and CHIP_UNDERRUN stays
       at zero (R10)
   * - bit_edge
     - A B1I bit transition in mid-integration before NH sync, and 20-epoch
       integrations aligned to the bit edges after it (R11)
   * - spacing_limits
     - E-L spacing at 1/16 and 1.5 chips for B1I and at 1/16 and 1/2 chip for
       B1C (R14)
   * - n7_wrap
     - N = 7 in B1C pilot mode across the 18,000-epoch wrap (S5)
   * - zero_doppler
     - A joint-mode channel at 0 Hz apparent B1C Doppler, with the dither of
       S1 in the carrier tables

Closed loop and DMA
-------------------

These tests exist. The closed-loop ones run one B1C pilot channel handed off by
the host, replay the run in the model from the words, slews and steps of the
dump records, and check every dump record and the latched fields of every
measurement record bit for bit. The AXI4 memory model checks every burst rule
of the specification.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - loop_b1c_track
     - Handoff at 200 Hz and a quarter tick, records in memory against the
       replay, LATE_UPDATE and the loss counters at zero
   * - loop_b1c_lock
     - The same run to PLL lock declared, at +200 Hz and -200 Hz (long, in
       make test-long)
   * - loop_stall
     - The run with AXI stalls of up to 800 cycles, no record lost (long)
   * - dma_resp_err
     - A write response error stops its ring, counts and sets ERR, WPTR stays
       before the failing record, the other ring carries on, clearing ERR
       resumes
   * - dma_ring_full
     - A ring the host does not drain drops whole records and counts them
   * - reset_core_dma
     - A core reset with bursts in flight, no AXI valid during reset, the
       block works after it

Top-level tests, planned
------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - mode_sweep
     - One channel in each of the five modes, with dumps, symbols and
       measurement records against the model
   * - full_load
     - Targets 1 and 2 (below), and the record FIFO margin of review case R20
   * - restart_loop
     - A restart while a loop update of the old run is in flight. Nothing of
       the old run reaches the new run's loop state, and the stale update is
       counted (R5, S3)
   * - sec_phase
     - The pilot secondary-code phase written mid-run with the carrier locked
       both ways, and the half-cycle correction (R6)
   * - spacing_track
     - Tracking at both ends of the B1I and B1C E-L spacing ranges (R14)
   * - sec_ram_full
     - 63 pilot secondary codes loaded, and a channel tracking on the last
       one (R16)
   * - zero_doppler_loop
     - Joint mode at 0 Hz apparent B1C Doppler, closed loop through the
       correlators, with the B1C carrier started 0.06 cycle off the true phase
       at 50 dB-Hz and 1 ms integration. After 100 epochs the mean combined
       delay error over the last 50 epochs must be below T_s/32 (S1)
   * - n_change
     - N changed while partial sums are queued. Dumps match the model (S5)
   * - code_write_live
     - A host write to a code that a channel is using, with the outcome the
       specification gives
   * - acq_handoff
     - A B1C acquisition on a narrow grid, its confirmation search and the
       handoff into tracking
   * - reacq_all
     - All channels lose lock at once and are all reacquired, on a narrow grid
       (R15)
   * - dma_rings
     - Ring wrap, full ring, thresholds, a write response error that stops a
       ring until cleared, and bursts split at 4 KB boundaries
   * - counter_race
     - A counter cleared while it increments, and an interrupt status bit set
       in the cycle of its write-one-to-clear

Unit tests, planned
-------------------

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Test
     - Bench
     - Checks
   * - nco_shadow_race
     - NCO
     - A loop write placed on each cycle from three before to three after the
       dump read. A write in the dump cycle or later applies at the following
       dump
   * - nco_tables
     - NCO
     - Carrier table addresses and dither bit for bit against the model over
       long runs at several Doppler values, including 0 Hz
   * - acq_grid
     - Acquisition
     - The true delay midway between hypotheses and the Doppler midway between
       bins, for B1C and B1I (R7)
   * - acq_b1i_sign
     - Acquisition
     - B1I acquisition at Doppler of both signs (R8)
   * - acq_second_peak
     - Acquisition
     - The case of R19, where a running peak would lose the second peak
   * - acq_peak_spread
     - Acquisition
     - A strong peak spread over neighboring hypotheses and bins with a
       second peak elsewhere. The ratio comes out as the model's (S6)
   * - acq_confirm
     - Acquisition
     - The confirmation search bounds the handoff error to 0.3 tick and
       250 Hz (R21)
   * - acq_queue
     - Acquisition
     - Requests run in order, a full queue refuses and counts, and a bin
       spacing over 1/(2T) is refused
   * - disc_values
     - Loop
     - Every discriminator, magnitude, C/N0 and lock metric for random
       integration records, against the model within the CORDIC tolerance
       given in the specification
   * - loop_words
     - Loop
     - NCO words in each mode, including the 109/110, 1/770 and 1/763
       constant multiplies, bit for bit
   * - seq_states
     - Loop
     - Every state transition of lnt_chan_seq, the epoch budgets, fallback and
       retry, and the events
   * - delay_combine
     - Loop
     - The combined delay at the frame wrap and with c - s at exactly half a
       subcarrier chip (R13)
   * - nh_sync_quadrature
     - Loop
     - NH bit sync in BPSK-like mode with the B1I prompt held near
       quadrature (S4)
   * - jitter_sweep
     - Loop
     - Target 3, range jitter
   * - subcarrier_choice
     - Loop
     - Target 3, subcarrier chip choice
   * - lock_trials
     - Loop
     - Target 4 (R9, R21)


Targets
=======

All four targets are planned. None is measured yet.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Target
     - Test
     - Measurement and pass rule
   * - 1
     - full_load
     - All 24 channels in joint mode are started from staged contexts while an
       acquisition search runs. The run covers 20 ms of signal, and the memory
       model stalls the AXI4 write channels for random spans of up to 800
       cycles. At the end every loss counter (FIFO_OVERFLOW to DMA_RESP_ERR)
       must read zero, and every expected record must be in the rings
   * - 2
     - full_load
     - The same run with full dump records enabled. The records carry the NCO
       words in force, so the model replays the NCO and correlator arithmetic
       from the same samples. Every dump and every latched NCO phase must
       match bit for bit
   * - 3
     - jitter_sweep, subcarrier_choice
     - Range jitter is the standard deviation of the combined delay error over
       the last 2,000 of 3,000 integrations after coherent lock. It is
       measured at 30, 40 and 50 dB-Hz and at 1, 5 and 20 ms, and at each of
       the nine points it must be within 10% of the floating-point model's,
       run with the same noise draws. For the chip choice, 10,000 epochs at
       45 dB-Hz and 1 ms integration are run in COHERENT, and at most 10 may
       have a combined delay error of T_s/2 or more
   * - 4
     - lock_trials
     - 200 seeded trials in joint mode at 40 dB-Hz, with a handoff error drawn
       uniformly within plus or minus 500 Hz and half a tick. A trial passes
       when the channel reaches COHERENT within 400 epochs of its start. At
       least 190 must pass, and each miss is printed with its seed, its
       handoff errors and the state it reached


Invariants and corner cases
===========================

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Requirement
     - Where it is checked
     - Status
   * - Every sample enters each active channel's integration exactly once
     - Formal proof of the slot scheduler, the same property as SVA in the
       lnt_nco checker, and bit-exact dumps in corr_all_modes and full_load.
       At the sample path, smp_drift checks in-order delivery of every sample
     - SVA, smp_drift and corr_all_modes exist. The proof and full_load are
       planned
   * - NCO phases never jump outside a dump boundary
     - SVA in the lnt_nco checker (each phase advances by its frequency word
       except at the slot's dump sample), slew, and the latched phases of
       epoch_coincide and full_load
     - SVA, slew and epoch_coincide exist. full_load is planned
   * - The combined delay is always within T_s/2 of the code delay
     - SVA in the lnt_meas checker, delay_combine, and the measurement records
       of full_load
     - Planned
   * - A code epoch, a dump and the measurement epoch fall in one sample
     - epoch_coincide
     - Exists
   * - A loop write lands in the cycle that a dump closes
     - nco_shadow_race, and a cover point in full_load
     - Planned
   * - A B1I bit transition falls mid-integration
     - bit_edge
     - Exists
   * - The code-minus-subcarrier delay is exactly half a subcarrier chip
     - delay_combine
     - Planned
   * - A channel is restarted while the other slots carry traffic
     - restart
     - Exists
   * - Each reset alone, in mid-traffic, with an access in the first cycle
       after it ends
     - reset_smp, reset_core
     - Exists


Cover points
============

Cover points are cover properties in the checkers and covergroups in the
testbench, read from the coverage build. The coverage target will require all
of them to be hit, along with 90% of the RTL's lines and branches, and each
exclusion carries a reason. It joins CI once every unit runs at the top level.

The register checkers already carry four cover properties: an SLVERR write
response, AW, W and AR accepted in one cycle, an increment of a saturated
counter, and a refused register-bus access. Everything in the table below is
planned.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Cover points
   * - Sample path
     - Each width in each format, FIFO full, a flush with samples in flight,
       an epoch flag held over a dropped sample, blanking hold expiring, a
       histogram window ending
   * - Registers
     - A read and a write valid in the same cycle, an access in the first
       cycle after reset, each SLVERR cause, a counter cleared while it
       increments, an interrupt status bit set in the cycle of its clear
   * - Slot scheduler and NCO
     - A start at each of the 24 channel positions, a shadow write in the dump
       cycle, a commit with several pending words, a slew across an epoch, a
       half-cycle step
   * - Correlators and dump
     - A partial-sum FIFO holding 8 entries, a dump queue holding 24 or more
       records, each N in each mode, the closing flag at the epoch wrap
   * - Loop path and sequencer
     - Each state transition, fallback and retry, an ambiguity correction
   * - Measurements
     - A combined delay tie, a rounding across the frame wrap, an epoch, a
       dump and a code epoch in one sample
   * - Acquisition
     - A full request queue with pending bits set, a peak list replacement
       from another Doppler bin, a refused bin spacing
   * - DMA
     - A record FIFO level above 430 words, a full ring, a ring wrap, a
       write response error, a burst split at 4 KB


Formal
======

SymbiYosys will prove the slot scheduler's exactly-once delivery on lnt_nco at
a reduced size (one engine and a few slots), with a sample source that can
stall and channel starts at any cycle. The properties are that each sample
reaches each active slot exactly once and in order, that a start commit takes
the place of that slot's write-back and no other write-back is lost, and that
host and loop writes never meet a write-back. We aim for an unbounded proof by
induction, and a bounded result states its depth. Each property is also
written as concurrent SVA in the lnt_nco checker and runs in every simulation.

Further candidates, in the same way, are the shadow pending flag (an update is
neither lost nor applied twice when a set meets a clear), the code SRAM port
(a prefetch request is served within its deadline) and the record FIFO
(nothing lost or duplicated). All formal work is planned, and the formal
target joins CI once every unit runs at the top level.


Mutants
=======

Mutants are deliberate one-line faults in the RTL, used to check that the tests
catch real bugs. Each is applied to a copy of the RTL under the build folder,
never to the tree itself, and run against the test named for it. There are 30
in all across the units, half of them in control logic.

A script draws the lines with shuf from a fixed random source and picks each
line's fault from a fixed list of operators (for example a comparison turned
around, an inverted condition, swapped ternary arms or a constant off by one).
The rows go into one table in dv/mutants, which holds the old text, the new
text, the kind (control or data) and the catching test. The table is committed
before any run. A row leaves it only if the mutant does not build or its line
is gone, and later draws only add rows.

A mutant is killed when its test fails with an $error, a failed assertion or
the watchdog. A build error or a time-out is reported and is not a kill. A
survivor gets a new test or is proved equivalent with eqy or mcy, and at most
two may be waived, each with a reason.

A unit's share of the 30 joins CI as soon as its own tests pass. At present
these are the shares of lnt_smp_in and lnt_regs, and the shares of the other
units are drawn as their RTL and tests arrive.


Runs
====

.. list-table::
   :header-rows: 1
   :widths: 15 60 25

   * - Target
     - What it runs
     - When
   * - lint
     - Verilator -Wall and slang on each shipped build, every waiver with a
       reason
     - CI, now
   * - test
     - The model self-test and every listed test under both simulators on
       fixed seeds, random_init from random initial state
     - CI, now
   * - elab
     - Synthesis reads the whole design and must find no unintended latch,
       combinational loop, undriven or multiply driven net
     - CI, now
   * - mutants
     - The active mutant shares, as above
     - CI, now
   * - coverage
     - Line, branch and cover-point coverage from the Verilator build
     - CI, once every unit runs at the top level
   * - formal
     - The SymbiYosys proofs
     - CI, once every unit runs at the top level
   * - pnr
     - Synthesis, place and route at both corners, equivalence of each routed
       netlist to its RTL, one top-level test on the synthesized netlist, and a
       start from X that must leave every control output known after reset
     - Release
