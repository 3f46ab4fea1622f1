=========
Test plan
=========

We verify Lenticular-GNSS against one C++ transaction-level model, written from
the specification without reference to the RTL. Every expected value in a test
comes from that model or from an independent calculation, never from the
design. Where the model and the RTL disagree, the specification decides which
one is fixed.

Every unit is built and runs at the top level. The model, the top-level tests
of the sample path, registers, correlator path, closed loop, modes and DMA,
ten unit benches and the measurements of targets 3 and 4 exist and run. Some
of them fail, and each failing one is named below with its reason in
dv/known_issues.txt. Top-level acquisition tests, a full-load run for targets
1 and 2, the NCO bench, formal proofs and coverage are planned and are marked
so.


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
       of the design, and beside them the integer loop filters and a
       discriminator reference that the RTL must match bit for bit or within
       the CORDIC tolerance
     - Exists
   * - Correlator output generator
     - Correlator values of one integration computed from the true signal
       state and the replica state, with correctly correlated Gaussian noise,
       for the loop tests
     - Exists
   * - Measurements
     - Latched NCO state, combined delay with the frame wrap, record
       contents
     - Exists
   * - Acquisition
     - Mixer, decimation, requantization, search over the grid, non-coherent
       sums, peak list and ratio test, bit for bit
     - Exists
   * - DMA
     - Record formats and ring behaviour
     - Exists

The model carries nine self-tests (test_model, test_track, test_loop_model,
test_seq_model, test_records, test_acq_model, test_joint_start,
test_lock_model and test_doppler_ramp), which make test runs first. They
check the synthesizer's component powers, the B1I frequency and the noise
level, compare conversion results with hand-worked values, exercise the DC
removal, blanking and histogram rules, the correlator
path, the loops, the sequencer reference, the record formatter with the
combined delay, and the acquisition model's peak rules, and print their pass
and fail counts. test_joint_start runs the reference channel in mode 5 from
1,000 random starts on the settings of joint_coherent_fast, with each handoff
error up to twice the test's, and requires every start to reach the test's
end within its 30 epochs with the combined delay within T_s/4 of the signal.
The reference channel has no pilot check, so the study times the pilot
confirmation from the lock declaration, as the specification gives it.

test_doppler_ramp runs the reference channel in modes 5 and 1 at +49.9 kHz
and -49.9 kHz, moving outward at 300 Hz/s, on the dwells and profiles of
joint_coherent_fast with handoff errors drawn up to the test's, 50 starts at
each end, and requires every start to hold COHERENT (mode 5) or PLL lock
(mode 1) to epoch 300, with the combined delay within T_s/4 of the signal.
It fails and is a known issue: 3, 0, 2 and 0 of 50 starts hold, and the
others lose carrier lock from epoch 68 on. The pull-in profile has PLL_K3 = 0
and FLL_K2 = 0, so the acceleration state is zero when PLL_LOCK begins and
the ramp reaches the 30 Hz third-order lock PLL as a step of acceleration.
That loop's complex poles are damped by only about 0.2 (the roots of
s^3 + 2.4 s^2 + 1.1 s + 1), and the phase error swings to about 0.13 cycle,
where the PLL lock metric, cos(4 pi phi), stays below 0.4 for longer than
SEQ_LOSS_COUNT. The command line takes another rate and lock PLL bandwidth:
at 100 Hz/s, or with a 40 Hz lock PLL at 300 Hz/s, 50 of 50 starts hold in
every case (carrier error at most 0.084 cycle and combined delay at most
0.138 T_s with the 40 Hz PLL).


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
A test also ends at its 30th error, so that a fault which fails a check on
every cycle stops in simulated time instead of running on to the watchdog.
clk_core runs at 400 MHz and clk_smp at exactly a tenth of it on average, with
a slowly wandering phase. A test can force a run of sample periods, which
fifo_overflow uses to overflow the sample FIFO. The bench makes no use of the
DUT's initial values.

Only imported DPI-C functions are used, with no exported time-consuming tasks,
so the same bench runs in the team simulator and in Verilator. Tests marked
one in the test list run in the team simulator only in make test and in both
in make test-full. Tests marked long run in make test-long, outside CI.
Verilator also measures line and branch coverage (make coverage, dv/cov/README.rst).
The project's tool notes say which simulator runs each step.

Assertions live in checker modules under rtl/chk that are bound to the RTL for
simulation. They check handshakes, FIFOs and the invariants below, and they
are written without the sequence operators or, within and [->N], which
Verilator does not check.

Unit testbenches
----------------

Only the hardest units get a bench of their own. Every bench below exists
except the NCO bench, which is planned. code_mem_unit, seq_unit, handoff_unit,
fll_unit, acq_unit, loop_unit and pullin_unit run in make test (acq_unit in one
simulator only). target3_unit, target4_unit, loopends_unit and the carrier
study run from their own make targets, outside CI.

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
   * - Sequencer bench (seq_unit)
     - lnt_chan_seq alone with a bench NCO, on directed records: registers,
       joint mode from the start to COHERENT, fallback and a code loss, B1C
       pilot lock timeout and carrier loss, a legacy B1I code loss, no loop
       request for a record that stops its channel, the ACQUIRE refusals and
       cancels, a detection waiting for TRACK_EN, the requests withdrawn by
       clearing TRACK_EN, a late start, the handoff words against a reference
       written from the
       specification, and random ambiguity windows
   * - Handoff bench (handoff_unit)
     - The handoff arithmetic of lnt_chan_seq against the handoff formulas in
       128-bit integers, and the start checks of lnt_nco for handoffs and
       host GOs side by side
   * - FLL bench (fll_unit)
     - The FLL half-sum products of lnt_dump and the one-epoch FLL
       discriminator of lnt_disc, against a reference written from the
       specification
   * - Acquisition bench (acq_unit)
     - lnt_acq with a model of the code memory port, fed from the synthesizer.
       Every host and sequencer result is checked bit for bit against the
       acquisition model and against the truth. Its cases are listed under
       unit tests below
   * - NCO bench (planned)
     - lnt_nco driven cycle by cycle, so that a loop shadow write can be
       placed on any cycle around the dump read and the carrier table
       addresses compared over long runs
   * - Loop bench (loop_unit, pullin_unit)
     - lnt_disc, lnt_chan_seq and lnt_loop, fed with model correlator outputs
       in closed loop through a model NCO with the specified update timing.
       loop_unit checks the discriminators against a double-precision
       reference, every committed word bit for bit against the integer loop
       reference in all modes, the sequencer states, commands, events, bit
       sync and pilot polarity, subcarrier lock in COHERENT at full B1I
       power and after a 35 dB drop of B1I power, 24 records through disc
       and loop within 10,000 cycles, a mode 1 run from a handoff 485.6 Hz
       off that must repeat bit for bit when the same handoff follows a loss
       of lock, mode 5 on the settings of the joint tests from a B1I
       replica phase at the edge of the non-coherent subcarrier discriminator
       (COHERENT without a fallback within 140 epochs, three starts), and 50
       pull-in trials at 60 dB-Hz. pullin_unit runs the
       requirement's 50 trials at 40 dB-Hz from 500 Hz and half a tick, with
       the floating-point model beside the RTL on the same noise. pullin_unit
       fails and is a known issue: 44 of 50 trials declare PLL lock within
       400 epochs
   * - Target benches (target3_unit, target4_unit)
     - The loop bench run for targets 3 and 4 (make target3, make target4),
       with the floating-point model on the same noise. Both are known issues,
       because the targets are not met (see Targets)
   * - Loop-end bench (loopends_unit) and coefficient computation (loop_coef)
     - The loop bench with one loop at a time at an end of its bandwidth
       range in the COHERENT profile of a mode 5 channel (make loop-ends), run
       as target 3 is. loop_coef computes the coefficients of the range ends
       and runs each loop's low end for 20 minutes with the register
       arithmetic against exact arithmetic. Both are described under Loop
       bandwidth ranges below. A known issue, because 5 of the 12 rows miss
   * - Carrier study (carrier_study)
     - The carrier table, dither and phase correction: the best 3-bit tables
       and the phase correction for each dither shape, the parked-carrier
       bias of each candidate through the bit-exact correlator model, and the
       0 Hz rows of target 3 in closed loop (make carrier-study)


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
   * - regs_map
     - Every register of the code memory, integrate-and-dump, discriminator,
       loop filter, sequencer, measurement, acquisition, DMA and NCO windows
       against a table typed from the specification: reset values, writable
       and ignored bits, read-only, write-only and write-one-to-clear
       registers, refused values with SLVERR and the REG_REFUSED count, the
       unmapped words around every register, and partial strobes and
       unaligned addresses in each window. Also the refusals that depend on
       other registers: ring base and size while EN is set, RPTR against
       SIZE, the slew limit after a LOOP_F_TICK change, the GO refusals,
       commands, and pushes at the DOPP_STEP limit and the host limit
   * - irq_sources
     - Each interrupt status bit raised by its own event at the top level:
       the bit stays clear until the event, the pin rises only with the
       enable, IRQ_PENDING follows, a write of one clears the bit and drops
       the pin, and the level stays while another enabled bit is set.
       ACQ_DONE is checked by acq_host. FIFO_OVERFLOW, CHIP_UNDERRUN,
       PSUM_OVERFLOW, DUMPQ_OVERFLOW and LATE_UPDATE have no event this test
       can cause and must stay at zero
   * - counter_race
     - BLANKED counting once a round, with every sample blanked. A write of
       one to its IRQ_STATUS bit is taken at each of the ten cycles of the
       round: exactly one of them leaves irq high (the bit set in the cycle
       of its clear stays set), and each later one drops irq for one cycle
       less. A clear of the counter at each cycle of the round, read a fixed
       time after the same sample: the count drops by one only for clears
       after that coincident cycle, so the increment in the cycle of the clear
       is kept. The counter part assumes that a counter clear lands as many
       cycles after its handshake as a clear of IRQ_STATUS, which the ports do
       not show
   * - fifo_overflow
     - 24 sample edges 1 ns apart, faster than the core's rounds, then slow
       edges that drain the FIFO, while two channels in manual operation write
       measurement and dump records. Every sample delivered with the gap flag
       counts once in FIFO_OVERFLOW and in SAMPLE_GAP, both status bits and
       irq are set, each sample after a gap is the capture that followed the
       lost ones, and measurement records carry GAP until the bit is cleared.
       After the clear nothing counts again and the records stay bit-exact

reset_core_dma repeats the core reset with DMA bursts in flight, and
reset_smp_tracking and reset_core_tracking repeat both resets with channels
tracking.

No event at the ports can cause a chip underrun. The code phase advances by at
most one tick a sample, a start fills the prefetch buffers before its start
sample, and refills go first on the code SRAM port. code_mem_unit drives the
underrun path of lnt_code_mem alone (a jump ahead, a step back and a jump at
the start) and checks the flag and the repeated chip. The CHIP_UNDERRUN
counter, its status bit and irq, and the UNDERRUN flag of the dump record are
not checked at the top level.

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
   * - lengths_all_modes
     - One channel for each mode and each length it may take without a
       confirmed pilot (1, 2, 4, 5, 10 and 20 in mode 1, and 1, 2, 5 and 10 in
       modes 2 to 5), plus N = 7 and N = 20 in modes 3 and 4, which fall back
       to 5 and 10. Each channel starts on its grid at the fast code word, and
       its length in force is checked against the rule of the specification
   * - zero_doppler
     - A joint-mode channel at 0 Hz apparent B1C Doppler, with the dither of
       S1 in the carrier tables
   * - code_write_live
     - Words of the B1I and pilot codes inverted while legacy, pilot and joint
       channels use them, four whose first chip lies 40 to 72 chips ahead of
       every replica and four that end 3 to 35 chips behind them. By the
       prefetch rule these change over exactly, so every integration matches
       the model with the write applied. A word inside the 32-chip buffer
       changes over at a chip the specification leaves open, and is not
       written (long, make test-long)
   * - corr_smp_formats
     - Every sample width from 2 to 8 bits in two's complement and
       sign-magnitude, with the source quantized to it and random upper bits.
       A legacy, a pilot and a joint channel run for an epoch at each format,
       every sample is checked against the sample-path model and every
       integration against the correlator model (long, make test-long)

Closed loop and DMA
-------------------

These tests exist. The closed-loop ones run a B1C pilot channel handed off by
the host, replay the run in the model from the words, slews and steps of the
dump records, and check every dump record and the latched fields of every
measurement record bit for bit. The AXI4 memory model checks every burst rule
of the specification. loop_b1c_lock passes on the present loops (36 million
core cycles); loop_stall passed before the latest changes to the loops and has
not been run since.

A stop cuts the integration in progress, and that integration has no record,
so the replay does not know the words its dump applied. Measurement records
latched past the last dump the model had reached at the stop are therefore not
compared. A symbol record that runs past such a dump is matched on its header,
kind and tag, and its sums are left unchecked, unless the test reads the
carrier and code words from the stopped channel and gives them to the replay
(``LoopHarness::stop`` with ``read_words``). That is allowed only where the
last dump applied no slew and no step, as in PLL_LOCK with the pilot confirmed.
Symbols can run past a dump only in mode 4 with N not dividing 10, because
elsewhere every symbol edge falls on a dump.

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
   * - loop_b1c_lock_ci
     - The run to PLL lock from +3 Hz and 0.1 tick at an unknown carrier
       phase, with a 5-epoch pull-in, a 3-epoch PLL dwell and lock required
       within 40 epochs, every record bit-exact (make test, one simulator).
       Lock is held 12.9 epochs after the start at seed 1
   * - spacing_track
     - Legacy B1I channels at E-L spacings of 1/16 and 24/16 chip and B1C
       pilot channels at 1/16 and 8/16 chip, each with profiles whose DLL gain
       follows its spacing, tracked for 12 epochs in PULL_IN from handoffs
       40 Hz and up to 0.1 tick off (0.012 and 0.025 tick at 1/16 chip).
       Every record matches the replay, and at the end the carrier is within
       92% of the handoff error and the code within 0.06 tick of the signal
       (R14) (long, make test-long)
   * - b1i_doppler_ends
     - Legacy B1I at +49.9 kHz and -49.9 kHz apparent Doppler, each moving
       outward at 300 Hz/s (about 6 g), tracked for 60 epochs in PULL_IN from
       handoffs 40 Hz and 0.1 tick off, with the checks of spacing_track
       except the carrier bound. A 40 Hz handoff error lies outside the
       17 Hz lock-in range of the 40 Hz pull-in PLL, so the first-order FLL
       (25 ms) pulls it in while the word carries up to 27 Hz of the PLL's
       proportional swing. After 14 epochs the error therefore depends on the
       start's carrier phase and may exceed the handoff error (in 400 starts
       of the reference channel up to 54 Hz, and beyond the 36.8 Hz bound
       of spacing_track in 8 and 11 of 200 at the two ends). The run
       therefore lasts until the PLL has caught, where a phase-locked
       second-order PLL follows the ramp with no frequency error. The last record must then lie within 5 sigma
       of the pull-in loop's word noise at 55 dB-Hz (12.0 Hz), which the test
       computes from the loop equations and the discriminator noise. At 14
       epochs seed 1 ended 25.0 and -35.0 Hz off, inside the 36.8 Hz bound
       of spacing_track that the test used then. The 60-epoch run of seed 1
       shows why: the -49.9 kHz channel was 0.3 Hz off at 8.9 epochs when its
       two-quadrant PLL slipped half a cycle, the wrap of e_p from +1/4 to
       -1/4 moved the word by K1/2 = 53 Hz to -52 Hz, and the FLL took it
       back to -14 Hz by 17.9 epochs, where PLL_LOCKED set. The +49.9 kHz
       channel slipped the same way at 6.9 epochs (57 Hz). Passes at seeds 1
       and 2 in the simulator, 24.3 million core cycles each: the last
       records are -3.86 Hz and -0.0027 tick off (+49.9 kHz) and 1.84 Hz and
       0.0005 tick off (-49.9 kHz) at seed 1, and -2.85 Hz and -0.0070 tick
       and 1.70 Hz and 0.0076 tick at seed 2. From epoch 30 on, the records
       lie 2 to 5 Hz on the side the ramp pulls away from (about -4 Hz at
       +49.9 kHz, +4 Hz at -49.9 kHz) with excursions to 9.4 Hz, and
       PLL_LOCKED drops out for several epochs at a time. A phase-locked loop
       would show no such offset, and the first-order FLL alone would lag by
       7.5 Hz, so the pull-in PLL probably still slips now and then at
       55 dB-Hz under this ramp. The computed noise (2.4 Hz) does not cover
       these excursions, and the 12.0 Hz bound on the last record lies only
       2.6 Hz above the largest of them. Not traced further (long, make
       test-long)
   * - joint_doppler_ends
     - Joint mode at +49.9 kHz and -49.9 kHz apparent B1C Doppler, the carrier
       its loop controls (B1I at 109/110 of that, 49.45 kHz), each moving
       outward at 300 Hz/s, tracked for 60 epochs from handoffs 40 Hz and 0.1
       tick off, with the checks of spacing_track and STALE_DROP at 0 before
       the channels are stopped. The 70-epoch pull-in dwell keeps both channels
       in PULL_IN, where mode 5 tracks the B1I prompt with the subcarrier
       branch open and the pull-in loop of b1i_doppler_ends, so the run
       length and the carrier bound are that test's, the bound scaled by
       110/109 for the B1C word (12.1 Hz). At 14 epochs, the old length, the
       reference channel of the model on this stimulus ended beyond the old
       36.8 Hz bound in 7 and 9 of 200 starts at the two ends (up to 57 Hz),
       and at 60 epochs within 8.1 Hz in 400 of 400. Seeds 1 and 2 pass in
       the simulator, 24.3 million core cycles each: the last records are
       -1.77 Hz and -0.0155 tick off (+49.9 kHz) and 1.74 Hz and 0.0112 tick
       off (-49.9 kHz) at seed 1, -3.37 Hz and 0.0053 tick and 3.67 Hz and
       -0.0126 tick at seed 2. At 14 epochs the seed 1 run had shown 3.39 and
       -4.61 Hz. For 15 to 20 epochs after the first catch PLL_LOCKED was
       clear and the records lay 4 to 15 Hz on the side the ramp pulls away
       from, as in b1i_doppler_ends (14.7 Hz at epoch 27 of seed 2, above the
       bound that applies to the last record), so a run whose last record
       falls into such a stretch would fail. The pilot
       PLL, the subcarrier loop and COHERENT are run at these Doppler values
       by joint_doppler_ends_coherent (long, make test-long)
   * - joint_doppler_ends_coherent
     - The channels of joint_doppler_ends on the handoff errors, dwells and
       profiles of joint_coherent_fast (2 Hz, 0.005 tick, both carrier
       phases 0.05 cycle off, a 3-epoch pull-in, the other dwells 1 epoch),
       60 dB-Hz. Both must pass PULL_IN, PLL_LOCK, SC_ENABLE and AMBIGUITY to
       COHERENT within 40 epochs and hold it for 10 epochs with the pilot
       polarity confirmed. Every dump and measurement record matches the
       replay, the states follow in order, every loss counter, LATE_UPDATE
       and STALE_DROP read 0, no loss event is raised, and each record in
       COHERENT has the combined delay within T_s/4 of the signal's code
       delay. The carrier error of each record in COHERENT must lie within
       6 sigma of the lock PLL's word noise (2.77 Hz, P_C taken at 57 dB-Hz)
       of a noise-free run of the specification's carrier loop from the same
       start. The ramp reaches the third-order lock loop as a step of
       acceleration, so the error is a transient of several hertz, not noise.
       The replica starts 0.081 cycle ahead of each carrier, not 0.05, because
       the wipe-off table under its dither reads 1/32 cycle ahead of the NCO
       phase and the staged phases leave that out. The code error at the end
       must lie within the handoff error plus 6 sigma of the pull-in DLL's
       jitter (0.0145 tick). The run ends about 16 epochs after the start,
       long before the loss of lock that test_doppler_ramp shows on these
       profiles. Passes at seeds 1 and 2 in the simulator: both channels
       enter COHERENT 5.96 and 5.46 epochs after the start and the run ends
       after 16.0 and 15.5 epochs, with 12 or 13 records in COHERENT per
       channel, the combined delay within 0.0092 T_s of the signal and the
       carrier within 2.01 Hz of the noise-free loop. The last records are
       -5.68 Hz (noise-free loop -5.05 Hz) and 0.0041 tick off at +49.9 kHz
       and 0.49 Hz and -0.0045 tick off at -49.9 kHz at seed 1, -4.70 Hz and
       0.0045 tick and -0.74 Hz and -0.0049 tick at seed 2, 6.93 and 6.73
       million core cycles (long, make test-long)
   * - late_update
     - Two pilot channels in closed loop with the integration output held
       over two dumps. LATE_UPDATE counts exactly one late update per channel,
       with its status bit and irq, DUMPQ_OVERFLOW stays at zero, nothing more
       counts once the output flows, and every record matches the replay. The
       specification gives a late update no record flag. The two queued
       integrations of each channel are taken one at a time, which the
       one-record-per-channel assertions of lnt_disc and lnt_chan_seq and the
       covers of the hold in lnt_disc's checker show. Fails, a known issue:
       at seed 1 channel 0's pull-in PLL slips half a cycle nine epochs after
       its 40 Hz handoff and ends 59.55 Hz off. The same run without the hold
       slips at the same epoch, so the slip is not caused by the late updates
       (long, make test-long)
   * - loop_stall
     - The run at -200 Hz with all 24 channels running and AXI stalls of up
       to 800 cycles, no record lost (long, R20)
   * - dma_resp_err
     - A write response error stops its ring, counts and sets ERR, WPTR stays
       before the failing record, the other ring carries on, clearing ERR
       resumes
   * - dma_ring_full
     - A ring the host does not drain drops whole records and counts them
   * - full_load
     - Targets 1 and 2 with all 24 channels in subcarrier states and the
       record FIFO peak of review case R20 (long, make test-long and make
       full-load; see Targets)
   * - full_load_ci
     - The same run with the shortest dwells and a window of 2 epochs, which
       need not hold a B1I symbol (make test, one simulator)
   * - recfifo_peak
     - With both AXI write channels held, 16 channels fill the record FIFO:
       DMA_FIFO_PEAK rises and never falls, lies within the reader's
       four-beat buffer of the words the rings finally receive, restarts from
       the level at a write with words held, holds while the FIFO drains and
       reads 0 after a write on the empty FIFO
   * - psum_loss
     - The testbench holds lnt_dump's integration output over three dumps of
       24 channels: exactly the integrations closed beyond the 32-entry queue
       are dropped and counted in DUMPQ_OVERFLOW. Then it holds the symbol
       output from before the first B1C data symbol completes until partial
       sums are lost, and releases it a quarter epoch past the next edge
       (3.0 ms at seed 1): PSUM_OVERFLOW equals the partial sums missing from
       the records, LOST is set exactly where one is missing, at least one
       integration runs on over a lost closing sum, each run-on record's
       sums, words, slew and steps match the model, and every other record is
       bit-exact. No loss can come before the first symbol, 10 epochs after
       the start, so the run takes 6.8 million core cycles (long, kills
       mutant M015)
   * - reset_core_dma
     - A core reset with bursts in flight, no AXI valid during reset, the
       block works after it
   * - reset_smp_tracking
     - Two sample resets (long and one edge) while four channels track with
       dump, symbol and measurement records: SMP_READY low through reset and
       flush, an ARM in the first core cycle after release refused, the
       capture at the release edge flushed, SAMPLE_GAP once per reset, GAP in
       the measurement records until cleared, the time mark disarmed, and
       every record bit-exact to the replay
   * - reset_core_tracking
     - Two core resets (about 170 cycles and one cycle) with bursts in flight
       under AXI stalls: AXI4-Lite readies, AW and W valid, bready and irq low
       throughout, a write and a read driven in the release cycle and in the
       first cycle after it complete normally, every register back to its
       reset value, the code SRAM kept, and the channels restarted bit-exact
   * - dma_rings
     - Measurement, B1C data and B1I symbol, and dump records of three
       channels on staged words, each checked bit for bit against the replay,
       in rings that cross a 4 KB boundary and whose sizes no record length
       divides, so records wrap and split at the ring end. After each epoch
       the host compares WPTR, MEAS_RING_FULL, FULL and MEAS_RING_THR with a
       model of the free space: a record that exactly fills the ring, an
       epoch with no room and no WPTR advance, RPTR freeing part of the ring,
       THRESH 0, and EN set again restarting at offset 0. Then an epoch
       that ends exactly at THRESH 21 without a wrap must set MEAS_RING_THR.
       With THRESH at 42, above the 21 words of one epoch, an epoch whose
       records carry WPTR past the ring end to below RPTR, with fewer than
       THRESH words used, must leave the bit clear, and the next one, which
       leaves WPTR below RPTR with exactly THRESH words used, must set it.
       The test fails if the ring model did not see all three cases

Corner cases
------------

These tests exist and run in make test, in the team simulator only, except
those whose row says make test-long.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - comb_delay_corners
     - The combined delay of measurement records in manual operation with
       c - s exactly half a subcarrier chip and just below it, near the frame
       end, where the combined delay wraps past the frame while the code delay
       does not, and near the frame start, where a negative value wraps to the
       frame end, against the formula. COMB_VALID stays clear outside
       COHERENT (R13)
   * - reacq_request
     - A loss of code lock in PULL_IN puts the channel in REACQ with
       CHAN_EVENT, and with ACQ_EN clear and the queue filled by four host
       requests (a fifth refused) the request stays pending. Clearing events,
       STOP cancelling the request, and the ACQUIRE refusals (mode 0, a
       Doppler step over the limit of the block, a search entry of the wrong
       code length) and acceptances (R15)
   * - epochs_change_queued
     - EPOCHS written for six channels a few samples after an epoch edge,
       while the partial sums of that edge from all 24 channels are still
       queued. Each write applies at the channel's next dump, and every dump
       matches the model (S5)
   * - restart_in_flight
     - A channel restarted by a GO a few samples after its dump, while the
       loop update of that integration is in flight and eleven other channels
       carry traffic. The old run's update is dropped and counted in
       STALE_DROP, and the first records of the new run hold its staged words
       (R5, S3)
   * - meas_overrun
     - Measurement epochs on 24 channels in manual operation with records
       on, 3 to 1,100 samples after a latched one, and 1,000 samples after
       it behind a burst of ignored ones. An epoch within 3 samples of a
       latched one is ignored, one 1,000 samples or more after the last
       latched epoch is latched, an ignored epoch leaves no record and counts
       MEAS_OVERRUN instead of MEAS_EPOCHS, BUSY is clear 1,000 samples after
       a latch, and every record's latched fields match the model (R1)
   * - stop_cancels_request
     - Three channels wait in REACQ behind four host searches. NCO_START STOP
       and the STOP command cancel a pending request and return the channel
       to IDLE with the same effect on GEN, a STOP on a stopped channel with
       nothing pending changes nothing, a freed queue entry goes to the one
       request left, a host STOP removes that queued request, and no
       cancelled request returns
   * - stale_drop
     - Twelve restarts by GO of channels tracking eight satellites in
       PULL_IN, from 6 samples before to 2,500 samples after the channel's
       dump. STALE_DROP rises by 0 for a GO before the dump or in
       mid-integration, by 1 to 6 for a GO 2 to 6 samples after it and by at
       most 6 otherwise, and the first two dump records of each new run hold
       its staged words
   * - loss_track_off
     - 24 channels in PULL_IN of two epochs without code lock, the even ones
       an epoch ahead, so the last records of 12 channels reach lnt_loop
       beside the first records of the other 12. All 24 go to REACQ with
       CODE_LOSS and STALE_DROP reads 0. With four requests queued and 20
       pending, clearing CTRL.TRACK_EN returns every channel to IDLE with no
       request, empties the queue, and no request comes back once TRACK_EN
       and ACQ_EN are set again
   * - nco_snapshot_channels
     - Channels 0, 9 and 17 (one per engine, in modes 5, 1 and 3) started by
       the host in manual operation from random staged contexts that cross an
       epoch edge, so the context after every sample follows from the model.
       The sample of each snapshot is found from its NCO_B1C_PHASE, and the
       nine other live registers must hold the model's context of that
       sample: a snapshot read alone, snapshots of two or three channels
       taken before their values are read in several interleavings, one
       channel's snapshot taken halfway through another's reads, and a
       second NCO_B1C_PHASE read of a channel, which must take a later
       sample. Runs in both simulators
   * - manual_waiting_handoff
     - A mode 1 channel is sent ACQUIRE with TRACK_EN 0, ACQ_EN 1 and a B1I
       signal in the middle of three bins. Once the search and its
       confirmation have detected and the detection waits in REACQ, MANUAL
       is given and TRACK_EN set. For 8,192 samples, twice the lead of a
       handoff start, SEQ_CH_STATE stays REACQ with MANUAL, no STATE event is
       set, NCO_STATUS.RUN reads 0 and DUMP_NH_PHASE keeps VALID. AUTO then
       hands the detection off: the channel enters HANDOFF or PULL_IN with
       RUN 2, the STATE event and VALID cleared
   * - host_wait
     - All 24 channels on one context restarted at once while the host makes
       about 18,600 code-SRAM accesses: every access within the 64-cycle
       limit, reads in AXI4-Lite order, and CODE_STATUS.HOST_WAITING seen set
       while a write waits
   * - sec_ram_full
     - 63 pilot secondary codes, the last ending on the last word and one
       straddling word 2048, all read back, and two B1C pilot channels on
       entries 62 and 27 bit-exact to the model across a secondary chip edge
       (R16)
   * - acq_edge_bins
     - Host searches of the two outermost 500 Hz bins at each end of a grid
       from -50 kHz to +50 kHz, with B1I at -49.9 kHz and at +49.9 kHz, and
       of the +50 kHz bin alone with B1C at +49.9 kHz. Each result matches the
       acquisition model, and a detection lies within a bin of the truth (long, make test-long)
   * - acq_reacq_all_queue
     - 24 mode 1 channels on four satellites, started at the truth, hold PLL
       lock past SEQ_DWELL_PLL and then lose their signal together while
       CTRL.ACQ_EN is 0, so four requests fill the queue
       and twenty channels show REQ_PENDING. When the signal returns, every
       channel is handed off exactly once, each handoff checked against the
       specification, the acquisition model and the truth. The four queued
       requests are served first and the twenty pending ones in round-robin
       channel order. SEQ_DWELL_PULLIN is 1,000 epochs, longer than the 24
       reacquisitions, so every channel must still be in PULL_IN on the
       generation of its handoff at the end, with ACQ_STATUS empty, no
       ACQ_FAIL and every loss counter at 0 (R15, long, make test-long). About
       111 million core cycles, of which the 24 searches and confirmations take
       89 million. Not run to its end yet: a simulator run at seed 1 was
       stopped after 9 of the 24 handoffs (54.3 million core cycles) with no
       error, all 24 channels in REACQ 37.4 epochs into the outage, 4 queued
       and 20 pending, and the queued four handed off first

Modes in closed loop
--------------------

These tests exist and run in make test-long. Each starts one channel from the
host at 60 dB-Hz with handoff errors of 40 Hz and 0.1 tick, with AXI write
stalls of up to 800 cycles, and replays the run in the model. It checks every
dump, measurement and symbol record against the replay, the states the mode
may pass through, the lock flags against C/N0, the combined delay against the
formula and, in COHERENT, within 0.25 T_s of the signal, the events,
LATE_UPDATE at zero, and the final frequency and code phase against the
signal. Together with loop_b1c_track and loop_b1c_lock for mode 3 they take
the place of the mode_sweep test of the earlier plan.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - joint_b1i_legacy
     - Mode 1 to PLL lock, with the NH phase found by bit sync. Passes with
       the 50-epoch pull-in dwell (with 20 epochs the pull-in PLL was not yet
       locked and the lock loop rang until it lost lock)
   * - joint_bpsk_like
     - Mode 2 to PLL lock and a confirmed pilot, with the NH phase from the
       host. Passed with the earlier 20-epoch pull-in dwell (15.3 million
       core cycles), not rerun
   * - joint_bpsk_bit_sync
     - Mode 2 bit sync with the staging epoch 10 ahead of the signal and a
       random B1I carrier phase offset, so the NH phase found must be 10
       (S4). Passes
   * - joint_b1c_data_wrap
     - Mode 4 to a confirmed pilot, then N = 7 across the 18,000-epoch frame
       wrap, with data symbols matched (R6, S5). With the 50-epoch pull-in
       dwell, seed 1 failed on its last symbol, which ended one epoch after
       the last dump and before the stop, because the replay ran that epoch on
       the words of the integration before. The test now reads the words after
       the stop, and make build/test/sim/joint_b1c_data_wrap.result passes at
       seed 1: 65 dump records, 91 measurement records and 8 symbols matched
       in full, 36.3 million core cycles
   * - b1c_symbol_stop
     - Mode 4 from 5 Hz and 0.02 tick with a 16-epoch pull-in, N = 7 once the
       pilot is confirmed, and a stop half an epoch after a symbol edge that
       follows a 7-epoch dump by 1 to 6 epochs. The symbol ending at that edge
       must be written and match the replay bit for bit, with the words read
       after the stop, and those words must differ from the last record's.
       make build/test/sim/b1c_symbol_stop.result passes at seed 1: the dump
       at epoch 10368, the edge at 10370, 3 symbols matched in full, 14.9
       million core cycles. The same run with the replay on the old words
       failed on that symbol, as joint_b1c_data_wrap did
   * - joint_coherent
     - Mode 5 to COHERENT, with the combined delay valid in the records
       (R6, R13), from 40 Hz and 0.1 tick. The LOCK profile has a 25 Hz
       subcarrier branch, because the B1I replica phase at SC_ENABLE depends
       on the start sample and may sit at the edge of the non-coherent
       discriminator, where a 10 Hz branch does not hold SC_LOCKED within
       SEQ_DWELL_SC + SEQ_LOSS_COUNT epochs. The run is bounded at 150 epochs
   * - joint_coherent_ci
     - The same from 10 Hz and 0.02 tick with a 20-epoch pull-in, SEQ_DWELL_SC
       and SEQ_AMBIG_EPOCHS of 5 and 5 epochs in COHERENT. Passes: COHERENT
       60 epochs after the start, 6 records in COHERENT with the combined
       delay within 0.037 T_s of the signal, 26.5 million core cycles, in
       make test-long
   * - joint_coherent_fast
     - The same in make test, from 2 Hz, 0.005 tick and both carrier phases
       0.05 cycle off with the B1I phase tied to the B1C phase, a 3-epoch
       pull-in and SEQ_DWELL_PLL, SEQ_DWELL_SC and SEQ_AMBIG_EPOCHS of 1. It
       ends once COHERENT has held 4 epochs with the pilot polarity confirmed,
       bounded at 30 epochs, and needs at least 10 dump and 8 measurement
       records. Passes: COHERENT 6.0 epochs after the start, the end after
       13.1, 8 records in COHERENT with the combined delay within 0.0118 T_s
       of the signal, 5.7 million core cycles
   * - joint_fallback
     - Mode 5 to COHERENT, then subcarrier loss by threshold, FALLBACK with
       SC_LOSS, a retry that times out, a retry back to COHERENT and no retry
       beyond RETRY_LIMIT.SC
   * - joint_b1i_loss
     - Mode 5 to COHERENT, a 35 dB drop of B1I power long enough to lose the
       subcarrier, FALLBACK and a retry back to COHERENT without code or
       carrier loss. The test fails unless the B1I prompt power after the
       drop is at least 20 dB below that before it
   * - zero_doppler_loop
     - Joint mode at 0 Hz apparent B1C Doppler and 50 dB-Hz with 1 ms
       integration, started on the true words with the B1C carrier 0.06 cycle
       ahead of the true phase. The channel must reach COHERENT, and over the
       last 50 epochs of a run of at least 100 the mean combined delay error
       must be below T_s/32, with every record matching the replay (S1).
       The simulator run of make build/test/sim/zero_doppler_loop.result
       passes with a pull-in dwell of 20 epochs: COHERENT 73 epochs after the
       start, a mean error of -0.004 T_s over 54 records and at most
       0.019 T_s (49.5 million core cycles). Not run in Verilator yet

Top-level tests, planned
------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - acq_handoff
     - A B1C acquisition on a narrow grid, its confirmation search and the
       handoff into tracking
   * - reacq_all
     - All channels lose lock at once and are all reacquired, on a narrow grid
       (R15)

The sec_phase test of the earlier plan is not needed as a separate test:
loop_unit checks the half-cycle correction of a negative wiped pilot sum and
the secondary phase written with the carrier on either half-cycle, and
joint_coherent and joint_b1c_data_wrap confirm the pilot in closed loop at the
top level. restart_loop became restart_in_flight, and n_change became
epochs_change_queued.

Unit tests
----------

The cases of the earlier plan, with the bench or test that now holds each.

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Case
     - Where
     - Checks
   * - nco_shadow_race
     - NCO bench, planned
     - A loop write placed on each cycle from three before to three after the
       dump read. A write in the dump cycle or later applies at the following
       dump
   * - nco_tables
     - NCO bench, planned
     - Carrier table addresses and dither bit for bit against the model over
       long runs at several Doppler values, including 0 Hz. At the top level
       the dumps of corr_all_modes and zero_doppler already depend on them
   * - acq_grid
     - acq_unit
     - B1C and B1I signals with the true delay midway between hypotheses and
       the Doppler midway between bins, detected and within 0.3 tick and
       250 Hz of the truth (R7)
   * - acq_b1i_sign
     - acq_unit
     - A mode 1 sequencer request searches at center -LOOP_F_SC and finds a
       B1I signal at -44.85 kHz (R8)
   * - acq_second_peak
     - acq_unit, test_acq_model
     - Two copies of a signal one tick and one bin apart share one entry, and
       the second peak is below the weaker copy (R19)
   * - acq_peak_spread
     - acq_unit, test_acq_model
     - A strong peak spread over neighboring hypotheses and bins is rejected,
       and the model's neighbourhood rule across bins and the code wrap (S6)
   * - acq_confirm
     - acq_unit
     - A sequencer request confirmed on a fresh snapshot with the carried
       code phase, within 0.3 tick and 250 Hz of the truth (R7, R21)
   * - acq_queue
     - acq_unit
     - Requests in round-robin order, a full queue refusing and counting, a
       channel left waiting while the queue is full, cancels, and STEP_OK and
       the refusal of a bin spacing over 1/(2T) at every block length
   * - disc_values
     - loop_unit, fll_unit
     - Every discriminator, magnitude, C/N0 and lock metric for random and
       corner integration records against the double-precision reference
       within the CORDIC tolerance, and the one-epoch FLL in fll_unit
   * - loop_words
     - loop_unit
     - NCO words in each mode bit for bit against the integer loop reference
   * - sc_lock_loss
     - loop_unit
     - A mode 5 channel in COHERENT keeps SC_LOCKED in every record at full
       B1I power at 60 and 50 dB-Hz (N = 1, SHIFT 2) and 40 dB-Hz (N = 2,
       SHIFT 3), and at 30 dB-Hz (N = 10, SHIFT 4) in make target3, where
       that row is a known issue with target 3's. After a 35 dB drop of B1I
       power alone at 60 dB-Hz, SC_LOCKED clears within SEQ_LOSS_COUNT (10)
       epochs, FALLBACK follows with SC_LOSS and without CODE_LOSS or
       CARRIER_LOSS, and the retry reaches COHERENT once the power is back
   * - seq_states
     - seq_unit, loop_unit
     - The states, commands, events, fallback, retry and acquisition requests
       of lnt_chan_seq on the directed cases of seq_unit and in closed loop
   * - delay_combine
     - comb_delay_corners
     - The combined delay at the frame wrap and with c - s at exactly half a
       subcarrier chip (R13)
   * - nh_sync_quadrature
     - loop_unit, joint_bpsk_bit_sync
     - loop_unit checks the NH phase found by bit sync in modes 1, 2 and 5 in
       closed loop with the carrier started in phase. The B1I prompt away
       from the carrier phase is checked at the top level by
       joint_bpsk_bit_sync, which passes (S4)
   * - jitter_sweep
     - target3_unit
     - Target 3, range jitter (make target3)
   * - subcarrier_choice
     - target3_unit
     - Target 3, subcarrier chip choice (make target3)
   * - lock_trials
     - target4_unit
     - Target 4, 200 trials in each of modes 3 and 5 (make target4; R9, R21)
   * - loop_ends
     - loopends_unit, loop_coef
     - PLL, DLL and FLL bandwidths at the ends of their ranges at 1 and
       20 ms (make loop-ends)


Targets
=======

Targets 1 and 2 are measured at the top level by full_load (make test-long,
make full-load), which passes in the simulator. Targets 3 and 4 are measured on the loop bench, with model
correlator outputs and the floating-point model on the same noise, and neither
is met yet.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Target
     - Test
     - Measurement and pass rule
   * - 1
     - full_load (make test-long, make full-load)
     - All 24 channels in joint mode are started by the host from the
       signal's carrier phase, up to 5 Hz and 0.05 tick off, while a 201-bin
       B1C host search runs. Short pull-in and lock dwells (4 and 2 epochs)
       bring every channel to SC_ENABLE or later, and only then a window of
       20 code epochs is measured, in which every channel must hold a state
       with the subcarrier branch closed. The four satellites share one code
       epoch phase and one B1I bit phase, so all 24 channels dump in the same
       rounds and complete a B1I symbol at the same dump. The memory model
       stalls AW, W and B for random spans of 1 to 800 cycles. At the end of
       the window every loss counter (FIFO_OVERFLOW to DMA_RESP_ERR, and
       ACQ_REFUSED) must read zero from reset on, every channel must have
       written a B1I symbol record in the window, and the search must still
       be running. DMA_FIFO_PEAK, cleared at the window start, gives the
       record FIFO's peak for review case R20. B1C data symbols are formed in
       mode 4 only, so joint channels write none. full_load_ci runs the same
       steps with a window of 2 epochs in make test. Measured at seed 1 in
       the simulator: all 24 channels in SC_ENABLE 5.9 epochs after the
       first start, in AMBIGUITY from about 16 epochs and in COHERENT from
       about 26 epochs, so the window saw all three states and ended with
       every channel in COHERENT. Every loss counter zero, 24 B1I symbol
       records in the window, record FIFO peak 236 of 1,024 words in the
       window, about 5,700 stall spans per AXI channel, longest 800 cycles
   * - 2
     - full_load (make test-long, make full-load)
     - The same run with full dump records enabled. The records carry the NCO
       words in force, so the model replays the NCO and correlator arithmetic
       from the same samples. Every dump, measurement and symbol record must
       match bit for bit, with one dump record per code epoch of each
       channel's run and one measurement record per epoch flag. Measured:
       648 dump, 624 measurement and 24 symbol records matched
   * - 3
     - target3_unit (make target3), carrier_study (make carrier-study)
     - Range jitter is the standard deviation of the combined delay error over
       the last 2,000 of 3,000 integrations after coherent lock. It is
       measured at 30, 40 and 50 dB-Hz and at 1, 5 and 20 ms, and at each of
       the nine points it must be within 10% of the floating-point model's,
       run with the same noise draws. For the chip choice, 10,000 epochs at
       45 dB-Hz and 1 ms integration are run in COHERENT, and at most 10 may
       have a combined delay error of T_s/2 or more. Measured: RMS ratio 0.997
       to 1.017 at 40 and 50 dB-Hz for all three lengths and at 30 dB-Hz for
       5 and 20 ms. At 30 dB-Hz and 1 ms the channel goes to REACQ on
       target 3's setting, so target3_unit does not measure that row. With
       the weak-signal setting of Loop bandwidth ranges, loopends_unit
       measures it at 0.992, with the right chip in 3,000 of 3,000 epochs
       (make loop-ends, row 12). The right chip in 10,000 of 10,000
       epochs. At 0 Hz apparent B1C Doppler the
       carrier study gives 1.054, 1.044 and 1.017 at 40 dB-Hz and 1, 5 and
       20 ms, and 1.054, 1.053 and 1.035 at 50 dB-Hz, against at most 1.10.
       Its 5 and 20 ms rows measure 500 and 150 integrations, and the 20 ms
       rows run on target 3's coherent profile (10 Hz PLL), because a 30 Hz
       PLL at 20 ms loses lock in both paths
   * - 4
     - target4_unit (make target4), pullin_unit
     - 200 seeded trials in joint mode at 40 dB-Hz, with a handoff error drawn
       uniformly within plus or minus 500 Hz and half a tick. A trial passes
       when the channel reaches COHERENT within 400 epochs of its start. At
       least 190 must pass, and each miss is printed with its seed, its
       handoff errors and the state it reached. The bench also runs the
       trials in mode 3, where PLL lock declared counts. Measured: 66 of 200
       in mode 5 and 173 of 200 in mode 3 (the floating-point model 64 and
       175), and 41 of 50 in pullin_unit (mode 3)


Loop bandwidth ranges
=====================

The requirements give the PLL 1 to 40 Hz, the DLL 0.05 to 5 Hz and the FLL 1
to 20 Hz. loopends_unit runs each loop at each end of its range, at 1 and
20 ms, so twelve rows. A row starts a mode 5 channel as target 3 does, at
45 dB-Hz next to the truth, and locks it on a 15 Hz second-order PLL. At
COHERENT the signal drops to 40 dB-Hz, N moves to the row's length, and the
COHERENT profile takes over: the target 3 coherent profile (a 10 Hz
third-order PLL, a 1 Hz DLL, a 5 Hz subcarrier branch and no FLL) with the
row's loop set to the row's bandwidth. The FLL rows use a second-order FLL, on
e_fl at 1 ms and on e_f at 20 ms, where e_fl is not formed. The floating-point
model runs beside the RTL on the same noise and takes the RTL's sequencer
decisions.

A row is measured over 3,000 epochs, after 200 epochs of COHERENT or 2/B
seconds, whichever is longer, so that a 0.05 Hz DLL gets 40,000 epochs to
settle. It passes when the channel stays in COHERENT throughout and two RMS
ratios against the model are at most 1.10: the range jitter (the combined
delay, as in target 3) and the jitter of the loop under test (the B1C carrier
phase for the PLL and FLL rows, the code delay for the DLL rows). Every row is
printed, with MISS before a missed one. Row 12 is target 3's weak-signal row
below. LOOP_ENDS_ROW=k runs row k alone, on the signal draw that the full run
gives its first row, so its figures differ from those of row k in the full
run.

We lock on a second-order PLL because the frequency-rate state of a
third-order LOCK profile carries the wide loop's noise into COHERENT. With the
15 Hz third-order LOCK profile of target 3, the 1 Hz PLL row lost lock within
300 epochs of COHERENT, in the RTL and the model alike.

Measured at seed 1 (make loop-ends), loop under test and range ratios:

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 14 14 38

   * - Loop
     - B (Hz)
     - N (ms)
     - Loop ratio
     - Range ratio
     - Outcome
   * - PLL
     - 1
     - 1
     - 0.997
     - 0.997
     - Passes
   * - PLL
     - 1
     - 20
     - 0.987
     - 0.988
     - Passes
   * - PLL
     - 40
     - 1
     - 1.000
     - 1.000
     - Passes
   * - PLL
     - 40
     - 20
     - 0.928
     - 1.153
     - Lost lock after 760 epochs, the model too. B T is 0.8, past the
       stability of the discrete loop
   * - DLL
     - 0.05
     - 1
     - 1.206
     - 1.012
     - Missed: COHERENT held, right chip throughout, code jitter 0.0220
       tick against the model's 0.0182
   * - DLL
     - 0.05
     - 20
     - 0.974
     - 0.999
     - Passes
   * - DLL
     - 5
     - 1
     - 0.999
     - 1.000
     - Passes
   * - DLL
     - 5
     - 20
     - 0.998
     - 1.001
     - Passes
   * - FLL
     - 1
     - 1
     - 1.000
     - 1.000
     - Passes
   * - FLL
     - 1
     - 20
     - none
     - none
     - Lost lock before the measurement, the model too
   * - FLL
     - 20
     - 1
     - 1.000
     - 0.999
     - Lost lock after 206 epochs, the model too
   * - FLL
     - 20
     - 20
     - none
     - none
     - Lost lock before the measurement, the model too

The FLL rows fail on discriminator noise. e_f measures the phase advance
over half an epoch whatever N is, so at 40 dB-Hz a 1 Hz FLL on it moves the
carrier word by several hertz, which a 10 Hz PLL cannot absorb, and at 20 ms
there is no e_fl to use instead. A 20 Hz FLL on e_fl is too noisy at 1 ms for
the same reason. The DLL row at 0.05 Hz and 1 ms is the only one where the
RTL and the model part. The RTL matches the loop reference bit for bit there
as everywhere, and the reference forms the code word from the carrier aiding
and the DLL word rounded on their own, up to one LSB per update, where the
model rounds their sum once. loop_coef runs a linear 0.05 Hz DLL with the
same noise in both arithmetics: the ratio of the RMS of 3 s windows moves
between 0.62 and 1.11 from window to window with the two roundings, and
stays at 1.000 when the exact loop rounds as the reference does. The bench's code error of about 0.02 tick is
far above the thermal 0.0012 tick, and its source was not traced further.

loop_coef also shows that the coefficient formats hold the smallest
coefficients. Every coefficient of the range ends has a full 24-bit mantissa
and a relative error of at most 1e-7. Over 20 minutes of noise-free closed
loop at 1 and 20 ms, the register arithmetic leaves a bias against exact
arithmetic of at most 2.2e-7 tick for the 0.05 Hz DLL, 8.9e-7 cycle for the
1 Hz PLL and 2.3e-7 Hz for the 1 Hz FLL, each under 1% of that loop's jitter
at 50 dB-Hz, which is the pass rule. Without the loop, the truncation of
the products alone would drift the PLL's phase by 312 cycles in that time,
so it is the loop that holds the bias down, and it does so at these gains.
With the code word rounded to whole LSBs, the 0.05 Hz DLL settles on the
rounding edge, with a code error of 5e-6 tick at 1 ms and 1.2e-4 tick at
20 ms in both arithmetics.

Row 12 is target 3's row at 30 dB-Hz and 1 ms, run as target3_unit runs it
but with a weak-signal setting. On target 3's own setting the channel goes to
REACQ about 100 epochs into that row, because the 1 ms lock metrics stay under
their thresholds for more than SEQ_LOSS_COUNT (20) epochs. We tried four
settings on this bench, in runs of a temporary variant that is not kept, each
on a new draw of the signal:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Outcome at 30 dB-Hz and 1 ms
   * - Target 3's (PLL 10 Hz, DLL 1 Hz, subcarrier 5 Hz, loss count 20)
     - REACQ after 105 measured epochs
   * - The same with a loss count of 200
     - COHERENT held over 3,000 epochs, ratio 1.036, right chip in 98.0%
   * - Subcarrier 2 Hz and DLL 0.1 Hz, loss count 20
     - REACQ after 319 measured epochs
   * - Subcarrier 2 Hz and DLL 0.1 Hz, loss count 200
     - COHERENT held, ratio 0.999, but the right chip in 6.9% of the
       epochs, and in none after 6,000 epochs of settling, because the
       0.1 Hz DLL drifts off with the transient it inherits from the 1 Hz
       DLL of the LOCK profile

The last outcome is a transient, not the DLL's jitter. With the usual dwells
COHERENT begins some 100 epochs after the pull-in, whose 2 Hz DLL leaves the
DLL's rate state about 0.04 tick/s off (the mean DLL word in a temporary
trace of the row), and a 0.1 Hz DLL works that off only over seconds. The weak-signal setting (doc/lock_sequence.rst, Weak-signal row
of target 3) therefore holds subcarrier lock for SEQ_DWELL_SC = 1,500 epochs
on the LOCK profile's 1 Hz DLL first, and tracks in COHERENT on the lock
model's weak-signal loops: a 10 Hz second-order PLL (with a second-order PLL
in LOCK too), a 0.1 Hz DLL and a 2 Hz subcarrier branch. The lock metrics are
smoothed with DISC_LOCK_FILTER.SHIFT 8, so target 3's thresholds and loss
count of 20 stay. Row 12 also checks the right chip in at least 99.9% of its
epochs, the rate target 3 asks at 45 dB-Hz.

Row 12 measured with it in the full run: the channel holds COHERENT over the
3,000 epochs on the right chip in every epoch, and the range jitter is 0.992
of the model's (0.0256 T_s against 0.0258 T_s). Run alone
(``make loop-ends LOOP_ENDS_ROW=12 SEED=n``, n = 1 to 12), the row held
COHERENT and the right chip in every epoch at ratios of 0.91 to 1.03. A
temporary variant with SEQ_DWELL_SC at 1,000 left the right chip on 3 of
seeds 1 to 8. The
floating-point model in this row takes the RTL's sequencer decisions. The
lock model's own sequence at 30 dB-Hz is measured by make target4-model and
test_lock_model L4.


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
     - SVA, smp_drift, corr_all_modes and full_load exist. The proof passes
       (make formal)
   * - NCO phases never jump outside a dump boundary
     - SVA in the lnt_nco checker (each phase advances by its frequency word
       except at the slot's dump sample), slew, and the latched phases of
       epoch_coincide and full_load
     - SVA, slew, epoch_coincide and full_load exist
   * - The combined delay is always within T_s/2 of the code delay
     - SVA in the lnt_meas checker, comb_delay_corners, the measurement
       records of the closed-loop tests, and those of full_load
     - SVA, comb_delay_corners, the closed-loop tests and full_load exist
   * - A code epoch, a dump and the measurement epoch fall in one sample
     - epoch_coincide
     - Exists
   * - A loop write lands in the cycle that a dump closes
     - nco_shadow_race, and the cover property for a commit in the dump cycle
       in the lnt_nco checker
     - The cover property exists and is not read yet. nco_shadow_race is
       planned
   * - A B1I bit transition falls mid-integration
     - bit_edge
     - Exists
   * - The code-minus-subcarrier delay is exactly half a subcarrier chip
     - comb_delay_corners
     - Exists
   * - A channel is restarted while the other slots carry traffic
     - restart, restart_in_flight
     - Exists
   * - Each reset alone, in mid-traffic, with an access in the first cycle
       after it ends
     - reset_smp, reset_core
     - Exists


Cover points
============

Cover points are the cover properties in the checkers and the covergroups
bound beside them: every state and transition of lnt_chan_seq, each mode
against the integration length N at the NCO lanes, and the DMA's burst cuts
(record end, ring wrap, 4 KB split, length limit), drops (out of range, ring
stopped, ring full) and write errors per ring. make coverage reads them from
the coverage build and requires each to be hit or to carry a reason in
dv/cov/covergroups.txt, along with 90% of each unit's lines and branches.
dv/cov/README.rst gives the figures measured so far and the runs aimed at each
point. The table below is the plan the points were drawn from, and those of
its points that have no cover property or bin yet are still planned.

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

SymbiYosys proves the slot scheduler's exactly-once delivery on the scheduler,
the start module and the three NCO lanes at full size, because the package
fixes the numbers of engines and slots (dv/formal/README.rst). The start-write
properties (a start write is never overwritten by the old generation's
write-back and never shares the port with one) are proved without a depth
bound by PDR. The delivery properties (one record per channel per sample, the
start sample, the record generation) are proved without a depth bound by
k-induction. They are not inductive alone, so the harness adds six invariants
of the schedule, the lane pipelines, the checker's counts and the run states,
each asserted as well, and one step of induction then closes. CI runs both
proofs. Each property is also written as concurrent SVA in the lnt_nco_once
checker and runs in every simulation.

Further candidates, in the same way, are the shadow pending flag (an update is
neither lost nor applied twice when a set meets a clear), the code SRAM port
(a prefetch request is served within its deadline) and the record FIFO
(nothing lost or duplicated). The SVA forms exist and run in every
simulation; their proofs are not written yet.


Mutants
=======

Mutants are deliberate one-line faults in the RTL, used to check that the tests
catch real bugs. Each is applied to a copy of the RTL under the build folder,
never to the tree itself, and run against the test named for it. There are 30
in all across the units, half of them in control logic, and six more rows
bring every unit to three. One more row, M038, was added by hand: its fault
(the wrapped threshold compare of a ring off by a whole ring, so a wrapped
ring reads as past THRESH at any fill) passed every test until dma_rings
checked a wrapped ring under THRESH.

A script draws the lines with shuf from a fixed random source and picks each
line's fault from a fixed list of operators (for example a comparison turned
around, an inverted condition, swapped ternary arms or a constant off by one).
The rows go into one table in dv/mutants, which holds the old text, the new
text, the kind (control or data) and the catching test. The table is committed
before any run. A row leaves it only if the mutant does not build or its line
is gone, and rows are only ever added, by later draws or by hand.

A mutant is killed when its test fails with an $error, a failed assertion or
the watchdog. A build error or a time-out is reported and is not a kill. A
survivor gets a new test or is proved equivalent to the unchanged RTL, with the
Yosys equivalence passes or in a proof harness of its own (make
mutants-prove), and at most two others may be waived, each with its reason.

Of the 37 rows, 36 are drawn, three for every unit, and every unit's share
runs in CI.
M020 and M031 are proved equivalent by the Yosys equivalence passes. M010
changes only the reset value of the start indices, and is proved equivalent in
its readers' view by k-induction in a harness of its own
(dv/mutants/proofs/M010.sv), whose invariants say that the two copies hold the
same state except for the start index of a stopped channel.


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
     - The model self-tests, every listed test except those marked long, and
       the unit benches of make test, on fixed seeds, random_init from random
       initial state. Tests marked one and acq_unit run in one simulator, the
       rest in both. A test in the known issues list runs and is reported
       without failing the target
     - CI, now
   * - test-full
     - make test with every test and bench in both simulators
     - On demand
   * - test-long
     - The tests marked long, in the simulator: the closed-loop runs to lock,
       the mode tests and the longer corner and range tests
       (test-long-full adds Verilator)
     - Outside CI
   * - full-load
     - full_load, targets 1 and 2, in both simulators
     - Outside CI
   * - target3, target4, loop-ends, carrier-study
     - The target 3 and 4 measurements and the loop-end rows on the loop
       bench, the coefficient computation, and the carrier study
     - Outside CI
   * - elab
     - Synthesis reads the whole design and must find no unintended latch,
       combinational loop, undriven or multiply driven net
     - CI, now
   * - mutants
     - All 37 rows of the mutant table, as above, each beside the run of its
       test on the unchanged RTL in the same call
     - CI, now
   * - coverage
     - Line, branch and cover-point coverage from the Verilator build, with a
       report per unit (dv/cov/README.rst)
     - Outside CI; run over part of make test only, fails on the runs left out
   * - formal
     - The SymbiYosys proofs
     - CI, now, for both proofs
   * - pnr
     - Synthesis, place and route at both corners, equivalence of each routed
       netlist to its RTL, every clock-crossing group of lnt_smp_in within its
       delay bound after synthesis and after route, one top-level test on the
       synthesized netlist, and a start from X that must leave every control
       output known after reset
     - Release


CI length
=========

CI makes ``mutants test lint elab formal`` in one call, so the mutant rows,
the tests, the Verilator builds and the proofs share one job graph. On two
cores the call is bound by its CPU time (a clean-clone run of commit c8fa32a
held to two cores took 4,489 s), and on eight by its longest runs, so no run should be longer than its checks need.
The testbench prints the core cycles of a top-level run at its end, and the
simulator takes about 40 to 50 seconds for a million of them. A
mutant row runs its test on a mutated copy of the RTL and usually takes as
long as the test, because most faults are caught by an assertion or a final
check while the test runs on.

The table lists the longest runs of the CI call at seed 1, in millions of core
cycles in the simulator, before and after the changes below. Figures from
make sim-one and from the mutant row were run for this table. Those from make
test are from the logs of make test runs of the same tests.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - Run
     - Before
     - After
     - Measured by
   * - epochs_change_queued
     - 8.61
     - 8.61
     - make sim-one TEST=epochs_change_queued
   * - restart_in_flight
     - 8.09
     - 8.09
     - make test
   * - M015, psum_loss
     - about 19 (not run to its end)
     - 7.58
     - make mutants (row M015)
   * - psum_loss
     - 7.38
     - 6.78
     - make sim-one TEST=psum_loss
   * - joint_coherent_fast
     - 5.72
     - 5.72
     - make test
   * - loop_b1c_lock_ci
     - 5.64
     - 5.64
     - make test
   * - loop_b1c_track
     - 4.09
     - 4.09
     - make sim-one TEST=loop_b1c_track
   * - M026, on loop_b1c_track, now on dma_rings
     - up to 4.09 (not run)
     - 1.33
     - make mutants (row M026)
   * - M038, on dma_rings (a new row)
     - none
     - 1.33
     - make mutants (row M038)
   * - M035, on loop_b1c_track, now on dma_rings
     - up to 4.09 (not run)
     - 0.48
     - make mutants (row M035)
   * - dma_ring_full
     - 3.41
     - 3.41
     - make test
   * - M027, on dma_resp_err, now on dma_rings
     - 3.3
     - 0.07
     - make mutants (row M027)
   * - M036, on dma_resp_err, now on dma_rings
     - up to 2.86 (not run)
     - 0.07
     - make mutants (row M036)
   * - full_load_ci
     - 2.92
     - 2.92
     - make test
   * - dma_resp_err
     - 2.86
     - 2.86
     - make test

Builds and Verilator runs are counted in CPU seconds. The Verilator build of
the top-level testbench took 306 CPU-seconds (make build/verilator/build.ok
with JOBS=2), and the Verilator runs of every top-level test wait for it.
acq_unit in Verilator took 158 CPU-seconds for its 18.0 million
cycles (make build/test/unit-verilator/acq_unit.result), after a build of 54. For comparison, the simulator took 373 CPU-seconds for
epochs_change_queued, 350 for psum_loss and 414 for M015. The CPU figures
were taken on a machine shared with other simulations.

psum_loss cannot lose a partial sum before the first B1C data symbol
completes, because only a symbol that cannot be handed on holds lnt_dump back.
That symbol spans the 10 epochs of a B1C primary period from the start, so the
loss comes about 5.3 million core cycles in whatever the hold does. The test
now starts its channels half an epoch sooner, ends two epochs after the
release instead of three, and gives up after a hold of 4 epochs without a
loss instead of 32. Under M015 no loss is counted, so the old test held the
symbol output for the full 32 epochs, with the correlator checker failing on
every cycle of the loss, and the mutant run took about 19 million core cycles
by the test's timeline. It was not run to its end. A run of M015 on the test
before the hold bound changed was stopped past 7.9 million cycles with the
hold still on.

M026, M027, M035 and M036 moved to dma_rings, which passes on the unchanged
RTL in 1.33 million core cycles and kills all four, and M038 runs on it too.
M027 fails at 71,803 core cycles on the AXI4 4 KB rule, M036 (the planner's
compare of the boundary and ring-end lengths inverted) at 171,802 on the ring
bound and the DMA checker, M035 at 480,000 cycles on the measurement checker,
and M026 on the same checker's assertions over the whole run. M038 fails at
1,035,228 cycles, when the host finds MEAS_RING_THR set after an epoch that
wrapped under THRESH, and runs to the end of the test like M026.

epochs_change_queued and restart_in_flight were left at their length.
epochs_change_queued writes EPOCHS at 12 successive epoch edges, one per edge,
and its last 6 epochs carry the dumps that show where the last writes applied.
restart_in_flight needs two dump records of each of its 5 restarts before the
next one, which takes three epochs each.
