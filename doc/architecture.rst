============================
Lenticular-GNSS architecture
============================

Lenticular-GNSS is a 24-channel tracking baseband for the BDS-3 B1 band. Each
channel follows the B1I SCBOC(14,2) and the B1C pilot BOC(1,1) components of
one satellite together, and combines the precise but ambiguous subcarrier delay
of B1I with the unambiguous code delay into one range. All channels are fed
from a single 40 Msps complex zero-IF stream, share 216 time-multiplexed complex
correlators and one acquisition engine, and run their FLL, PLL, DLL and
subcarrier loops in a shared loop processor. The core runs at 400 MHz on ASAP7.

The specification gives the behavior at the ports and registers in full, and
this document explains how the block is put together and why.


Signal model
============

The front end is centered at f_B1 = 1575.42 MHz. The B1C components arrive at
0 Hz plus Doppler. B1I is transmitted at f_B1 - f_sc, with
f_sc = 14 f0 = 14.322 MHz and f0 = 1.023 MHz, so in our baseband it looks like a
BPSK(2) signal at -14.322 MHz. We follow the reference paper on coherent
processing of the BDS-3 B1I and B1C signals (Section 3) and treat the complex
subcarrier of B1I as a carrier offset. Each B1I correlator is wiped off by the
channel's B1I carrier NCO and uses a plain BPSK replica.

The frequency plan has integer ratios, and the loops use them for aiding:
f_B1 / f_sc = 110, f_B1 / (2 f0) = 770 and f_B1I / (2 f0) = 763. The true
subcarrier frequency carries code Doppler, so in joint mode the B1I carrier runs
at f_D (1 - 1/110) - f_sc plus the correction from the subcarrier loop.

Of the B1C power, the data component takes 1/4, the pilot BOC(1,1) part 29/44
and the pilot BOC(6,1) part 1/11. The signal synthesizer and the C/N0 scaling
use this split. Note that eq. (3) of the reference paper (Section 2.1) gives the
BOC(1,1) weight as the square root of 29/33, which is its share of the pilot
alone. The pilot BOC(1,1) part is in quadrature with the data and BOC(6,1)
parts (eq. (5) of the same section), and our local B1C carrier includes the
+pi/2 of the paper's y_B1C.

Number formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Quantity
     - Format
   * - Carrier NCO (two per channel, B1C and B1I)
     - 32-bit phase in cycles, 32-bit signed frequency word in cycles per
       sample, 32-bit integer cycle count
   * - Code NCO (one per channel)
     - Counts ticks of 1/(2 f0), which is one B1I chip and half a B1C chip.
       32-bit tick fraction, tick count modulo the code length in ticks (2046
       for B1I, 20460 for B1C), 32-bit unsigned frequency word
   * - Epoch
     - 2046 ticks (1 ms), the B1I code period and a tenth of the B1C primary
       code. The epoch counter runs modulo 18,000, the least common multiple of
       the B1I bit and NH periods and the B1C pilot secondary-code period
   * - Half-epoch
     - 1023 ticks. The correlator engines emit partial sums at each
       half-epoch
   * - Subcarrier chip
     - T_s = 1/(2 f_sc), about 10.5 m. One tick is 14 T_s
   * - Correlator input
     - 8-bit signed sample after format conversion, DC removal and blanking

Replicas
--------

All replicas of a channel are derived from its single code NCO. The B1I chip is
the tick count modulo 2046. The B1C chip is the tick count over two, the
BOC(1,1) sign is the tick parity (positive first), and the BOC(6,1) sign is the
parity of floor(6 x tick fraction). The E and L replicas sit half the E-L
spacing before and after P. The spacing is set in sixteenths of the chip of the
code concerned.

The two codes have different spacing limits. For B1I the range is 1/16 to 1.5
chips, because at 2 chips E and L would sit on the correlation zeros in lock and
the normalized discriminator would be noise over noise. For the B1C pilot it is
1/16 to 1/2 chip. The BOC(1,1) main peak has its zeros at plus and minus 1/3
chip, and a wider spacing puts E and L beyond them. With a spacing of 12/16
chip, for example, the loop can settle 0.1875 chip (about 55 m) away from the
peak. Register writes outside either range are refused.

The noise correlator multiplies the B1I prompt chip by a per-channel
maximal-length PRBS stepped once per tick. It sees no satellite and gives the
noise floor for the C/N0 estimate.

Carrier tables
--------------

Sine and cosine are 3-bit signed values (-3 to 3) read from a 32-entry table
addressed by the top five bits of the carrier phase plus a dither and a
phase correction. The specification gives the 32 entries and the correction.
The dither comes from a per-channel 16-bit LFSR that is loaded at channel
start and stepped once per sample of that channel, and it spreads uniformly over two table steps. Both
carrier NCOs of a channel use the same dither value in a sample. The
specification gives the LFSR polynomial and seed, and the model does the same.

We need the dither because near 0 Hz apparent Doppler the phase sits still and
the same entry is read for thousands of samples. The PLL then cannot see an
error smaller than half a table step. With an 8-phase table the B1C carrier
could settle up to 1/16 cycle off, and since the subcarrier delay is taken from
twice the carrier phase difference, this is a bias of T_s/8 (about 1.3 m). With a two-step dither a parked carrier
reads the mean of two neighbouring entries, so the table is chosen for those
pair means, which lie within 0.7 degree of their angles. Between two pair
means the mean still strays from the phase by up to 0.002 cycle, so a small
phase correction, looked up by phase bits 29:24, is added beside the dither.
The residual bias is then below 0.0007 cycle (0.0014 T_s, 1.5 cm), for a
correlation loss of 0.39 dB.
The acquisition mixers have no dither and keep the rounded table
round(3 cos(2 pi (k + 1/2)/32)).


Clocks, resets and ports
========================

There are two clocks. clk_smp is the front end's 40 MHz sample clock and
clk_core is the 400 MHz core clock. The core clock must be frequency-locked to
ten times the sample clock (both come from the receiver's reference oscillator),
and the async FIFO in lnt_smp_in absorbs the phase between them. All logic
except sample capture and the time mark runs on clk_core. Each domain has a
synchronous, active-low reset (rst_smp_n, rst_core_n).

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Port group
     - Clock
     - Description
   * - smp_i[7:0], smp_q[7:0]
     - clk_smp
     - One complex sample per clock, 2 to 8 significant bits, two's
       complement or sign-magnitude, LSB-aligned
   * - meas_epoch
     - async
     - Measurement epoch from the SoC timebase, synchronized in the sample
       domain and carried through the FIFO with a following sample
   * - time_mark
     - clk_smp
     - One-clock pulse at a programmed sample count
   * - s_axil_*
     - clk_core
     - AXI4-Lite slave, 32-bit data, 20-bit address
   * - m_axi_*
     - clk_core
     - AXI4 master, 64-bit data, write channels only, INCR bursts of at most
       16 beats that never cross 4 KB
   * - irq
     - clk_core
     - Level interrupt

A reset of one domain alone has a defined outcome. While either side of the
sample FIFO is in reset the other side stops, and before samples flow again the
FIFO is flushed by a request and acknowledge handshake between the domains.
Samples lost in a sample-domain reset are counted on the core side as a sample
gap, and measurement records are flagged until the host clears the flag. A
core reset restarts the sample index at zero and counts no gap. The time mark
must be reprogrammed after a sample-domain reset, because the sample counter it
compares against restarts.

No port accepts a transfer while the logic behind it is in reset. The AXI4-Lite
ready signals stay low during core reset, and the sample inputs are ignored
during sample reset. An access in the first cycle after a reset ends must work.

Clock crossings
---------------

Every signal that crosses between the clocks is in lnt_smp_in. Control
signals pass through flop-chain synchronizers (lnt_sync). The FIFO words and
the time-mark compare value cross without one, because the pointers and the
arming handshake hold them stable while they are taken. The configuration
registers (format, DC removal, blanking, histogram) are used on the core side
only, and meas_epoch enters the sample domain through its own two flops.

.. list-table::
   :header-rows: 1
   :widths: 24 14 8 54

   * - Signal
     - Direction
     - Flops
     - Why it is safe
   * - Link state, 2 bits
     - sample to core
     - 2
     - Every change other than a reset moves one bit, and a change of either
       bit stops delivery.
   * - Write pointer, 5 bits Gray
     - sample to core
     - 4
     - Moves one bit a write. A sample reset clears it on the same edge as the
       link state, and the two extra flops let the core see the link stop
       first.
   * - Fired toggle
     - sample to core
     - 4
     - Changes once a mark. Its clear at a sample reset reaches the core no
       earlier than the link state that masks it.
   * - Arm acknowledge, armed status
     - sample to core
     - 2
     - Levels of the four-phase arming handshake and a status bit.
   * - FIFO words, 18 bits
     - sample to core
     - none
     - A word is read at least three core periods after it is written, when
       the write pointer that announces it has passed four flops.
   * - Flush request
     - core to sample
     - 2
     - Level, held until the sample side answers through the link state.
   * - Read pointer, 5 bits Gray
     - core to sample
     - 3
     - Moves one bit a read. Its synchronizer is held clear until the sample
       side runs, and the words written while a core reset has it wrong are
       flushed.
   * - Arm request
     - core to sample
     - 2
     - Level of the arming handshake, dropped whenever the link stops.
   * - Time-mark compare value, 48 bits
     - core to sample
     - none
     - Loaded with the request and held until the next arm. The sample side
       takes it two sample clocks after it first captures the request.

The order of the link state against the write pointer and the fired toggle
holds while the link state arrives less than two core periods after them, less
the setup and hold window of the first flop and the clock skew within each
domain. One period covers a state that lands a core cycle late and the other a
first flop that goes metastable and resolves to the old value. Every crossing
path is held to one core period (2,500 ps) by a max-delay constraint, which
leaves about one period for the window and the skew, and the synthesis and
layout summaries fail when a crossing group is over that bound.


Units and interfaces
====================

The top level lnt_top has flat ports and contains only instances and interface
wiring. Units talk through SystemVerilog interfaces with modports.

::

    smp_i, smp_q, meas_epoch                          s_axil_*        irq
              |          time_mark                        |            ^
              v              ^                            v            |
      +----------------------+--+                  +------------------+--+
      |        lnt_smp_in       |                  |       lnt_regs      |
      +------------+------------+                  +----------+----------+
                   | samples                                  | register bus,
         +---------+-------------------------+                | configuration,
         v                                   v                | events
    +----------+ slot stream  +--------------+  chips   +-----------+
    | lnt_nco  |------------->| lnt_code_mem |<---------|  lnt_acq  |
    +----------+              +--------------+          +-----------+
      ^     |                        | slot stream         ^     |
      |     |                        | and chips           |     | results
      |     |                        v                     |     v
      |     |                 +--------------+    requests |  +--------------+
      |     |                 |   lnt_corr   |             +--| lnt_chan_seq |
      |     |                 +--------------+                +--------------+
      |     |                        | partial sums                 ^
      |     |                        v                              |
      |     |                 +--------------+                      |
      |     |                 |   lnt_dump   |                      |
      |     |                 +--------------+                      |
      |     |                   |          | integration records    |
      |     |                   |          v                        |
      |     |                   |     +----------+  discriminator   |
      |     |                   |     | lnt_disc |------------------+
      |     |                   |     +----------+  records
      |     |                   |          |
      |     |                   |          v
      |     |  shadow writes    |     +----------+
      +-----|-------------------|-----| lnt_loop |
            |                   |     +----------+
            | epoch latch       | symbols, dump records
            v                   v
      +----------+  records  +----------+
      | lnt_meas |---------->| lnt_dma  |-----> m_axi_*
      +----------+           +----------+

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - lnt_smp_in
     - Sample capture, async FIFO from 40 to 400 MHz, format conversion,
       DC-offset removal, pulse blanking with a programmable threshold and
       hold, magnitude histogram for firmware gain control, time mark
   * - lnt_nco
     - Slot scheduler, three NCO lanes (one per engine) with context and
       shadow storage, channel start, epoch latch banks, snapshot RAM of the
       live registers
   * - lnt_code_mem
     - 2 Mbit code SRAM with a code table (base and length per code),
       secondary-code SRAM, a 32-chip prefetch buffer per channel and code
       (B1I, B1C pilot, B1C data)
   * - lnt_corr
     - Three engines of nine complex correlators, each time-multiplexed over
       eight channel slots
   * - lnt_dump
     - Integrate-and-dump on the closing flag from lnt_nco, secondary-code
       wipe-off, FLL half-sums, symbol integration, dump queue with
       backpressure
   * - lnt_disc
     - One pipelined CORDIC (circular vectoring for atan2 and magnitude, linear
       vectoring for ratios), the discriminators, C/N0 and the lock detectors
   * - lnt_loop
     - Microsequenced, pipelined 32-bit multiply-accumulate datapath with
       per-channel filter state in RAM, which forms the NCO words
   * - lnt_chan_seq
     - Per-channel tracking state machine, bit sync, acquisition requests and
       handoff
   * - lnt_meas
     - Epoch latch RAM, combined delay, carrier cycles, Doppler
   * - lnt_acq
     - Mixer and 5:1 decimator, 4 ms snapshot, 512 parallel half-tick
       correlators over Doppler bins, peak and second-peak test
   * - lnt_dma
     - Record formatter, measurement and symbol rings, AXI4 master
   * - lnt_regs
     - AXI4-Lite slave, global registers, channel configuration, counters and
       interrupts, and the register bus to the other units

The shared cells are the RAM wrappers (lnt_ram_1p, lnt_ram_1r1w) and the
synchronizer wrapper (lnt_sync). All RAMs and synchronizers in the design are
instantiated through them.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Interface
     - From, to
     - Carries
   * - lnt_reg_if
     - lnt_regs to each unit
     - One register access at a time (address, write data, strobes), answered
       with read data and an error flag. Each unit decodes its window through
       the register-slave cell lnt_reg_slave, which applies the shared
       refusals and answers one cycle after the request, or later for an
       access that the unit holds (code-SRAM reads, NCO GO and live reads)
   * - lnt_cfg_if
     - lnt_regs to the units
     - Global control bits and the per-channel configuration (mode, N,
       spacings, code-table entries, profiles, tag)
   * - lnt_event_if
     - All units to lnt_regs
     - Counter increments, interrupt events and status levels
   * - lnt_smp_if
     - lnt_smp_in to lnt_nco, watched by lnt_acq
     - Valid and ready with the sample (I, Q, index, epoch flag, blank flag,
       gap flag)
   * - lnt_slot_if
     - lnt_nco to lnt_code_mem, and lnt_code_mem to lnt_corr (one per engine)
     - One slot per cycle: channel, generation, mode, sample, carrier table
       addresses, E, P and L chip indices, subcarrier signs, PRBS bit, and the
       load and push flags, and on a closing push the parity of its words row.
       lnt_code_mem fills in the chips it looks up and an underrun flag on the
       way to lnt_corr
   * - lnt_psum_if
     - lnt_corr to lnt_dump (one per engine)
     - Nine complex partial sums per slot and half-epoch, tagged with channel,
       generation, epoch count, the closing flag and the parity of its words row
   * - lnt_words_if
     - lnt_dump to lnt_nco
     - Read of the NCO words of a closing partial sum by channel and parity,
       answered a cycle later
   * - lnt_chip_req_if
     - lnt_acq and lnt_dump to lnt_code_mem
     - Word requests (code entry and chip index) answered with 32 chips, for
       acquisition replay and the secondary-code wipe-off
   * - lnt_shadow_if
     - lnt_loop to lnt_nco
     - Shadow writes of NCO words, slews, half-cycle steps and the commit,
       tagged with the generation. Host writes reach the same shadows through
       the NCO register window
   * - lnt_latch_if
     - lnt_nco to lnt_meas
     - Notice of a complete latch set with its sample index, a read port into
       the three latch banks by channel, and the release of the banks
   * - lnt_integration_if
     - lnt_dump to lnt_disc
     - Completed integrations, with the early, prompt and late half-sums for the FLL
   * - lnt_disc_if
     - lnt_disc to lnt_loop and lnt_chan_seq
     - Discriminator outputs, magnitudes, C/N0 and lock metrics per
       integration
   * - lnt_track_if
     - lnt_chan_seq to lnt_nco, lnt_dump, lnt_disc and lnt_loop
     - Per-channel tracking state (discriminator and branch selection, bit
       and secondary-code alignment), channel starts, and the busy reports
       that a restart waits for
   * - lnt_record_if
     - lnt_dump and lnt_meas to lnt_dma
     - Symbol, full dump and measurement records
   * - lnt_search_if
     - lnt_chan_seq and lnt_regs to lnt_acq, and back
     - Acquisition requests and results


Slot schedule
=============

A round is ten core cycles and handles one sample. The scheduler in lnt_nco
starts a round only when the FIFO holds a sample, so a round always carries a
sample. In cycles 0 to 7 each engine serves slots 0 to 7, and channel = 8 x
engine + slot. Because all three engines see the same sample in the same round,
all 24 channels can be latched on the same sample at a measurement epoch.

Each lane keeps its eight NCO contexts in two 1R1W arrays (lnt_ram_1r1w,
eight words of 360 and 359 bits of the 719-bit context), so both stay within
the 4,096-bit flop limit. The context of slot k is read in cycle k, reaches the
first update stage from the registered read port in cycle k+1 and is written
back three cycles after its read. The cycles that a round leaves free on each
port go to the host. Start writes take the free write cycles, and reads of the
live NCO registers take the free read cycles.

.. list-table::
   :header-rows: 1
   :widths: 15 25 30 30

   * - Cycle
     - Context read
     - Context write
     - Host access
   * - 0
     - slot 0
     - slot 7 of the previous round
     -
   * - 1 and 2
     - slots 1 and 2
     -
     - start write
   * - 3 to 7
     - slots 3 to 7
     - slots 0 to 4
     -
   * - 8 and 9
     -
     - slots 5 and 6
     - live read

A read of a word in the cycle it is written returns undefined data. A live
read that would meet the write-back of its slot waits one cycle, and the host
gets the data one cycle after the read. A slot read can only meet the start
write of its own slot. The start advances the channel generation, so the slot
is dropped in the first stage and the data is never used.

A read of NCO_B1C_PHASE takes the ten live values of its channel from one
such read into a staging register of the NCO register window. Over the next
five cycles the window copies them into the channel's own words of the snapshot
RAM (lnt_ram_1r1w, 120 words of 64 bits), where channel c has words 5c to
5c + 4 and each word holds two registers in address order. For example,
NCO_CODE_TICK of channel 9 is the upper half of word 48. A later read of the
other live registers is answered from the staging register when it holds that
channel, as fast as any other register, and otherwise from the channel's word,
one cycle later because the RAM read is registered. A channel's words are only
read while the staging register holds another channel, and the next context
read waits for the copy to finish, so a read never meets the write of its own
word. A flag per channel, cleared only by reset, records that the channel has a
snapshot. A live read of a channel without one takes a snapshot first, as a
read of NCO_B1C_PHASE does.

The RAM has no reset. Each lane keeps a written flag per slot, which reset
clears and the start write sets. A read of an unwritten slot, a collided read
and a cycle without a read all give zeros, so a channel that was never started
reads as zero and no unknown value leaves the lane.

Pipeline
--------

The per-slot pipeline runs through three units. lnt_nco reads the context,
advances the three NCOs, detects the half-epoch, the epoch and the end of the
integration, and computes the E, P and L tick indices. lnt_code_mem looks the
chips up in the prefetch buffers. lnt_corr makes the two complex carrier
wipe-offs with the 3-bit tables, applies the code and subcarrier signs and
updates nine complex accumulators. No stage holds more than one 32-bit add, so
the pipeline meets the 2.5 ns period at the slow corner.

The nine correlators of a channel are:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Correlator
     - Carrier NCO
     - Replica
   * - B1I E, P, L
     - B1I
     - B1I code at E, P, L
   * - B1C pilot P, E, L
     - B1C
     - Pilot code x BOC(1,1) sign at P, E, L
   * - BOC(6,1) P
     - B1C
     - Pilot code x BOC(6,1) sign at P
   * - B1C data P
     - B1C
     - Data code x BOC(1,1) sign at P
   * - Noise
     - B1I
     - B1I prompt chip x PRBS

Accumulators are 26-bit signed. A full-scale half-epoch cannot overflow them,
even when a slew stretches it to about 40,000 samples. At each half-epoch the
engine pushes the slot's nine sums, tagged with channel, generation and epoch
count, into its partial-sum FIFO (8 entries, one per slot) and the next sample
loads the accumulators instead of adding to them.

The NCO words an integration ran on (force_t in the package) are kept in
lnt_nco rather than sent down the slot stream. These are the base carrier and
code words, the slew and half-cycle steps applied at the dump that began the
integration, and the carrier words and length that the closing dump put in
force, about 250 bits. By the time the closing push goes out with the next
sample, the dump has already replaced the words in the context. So at the dump
we park the old words and the applied slew and steps in the push tags of the
context, and as the closing push is sent the lane writes them, together with
the new words, into its words array (lnt_nco_words). The array has one row per
slot and parity, 16 rows of 247 bits per lane, so it stays in flops. The slot
record, and after it the partial sum, carries only the parity bit of the row.
lnt_dump reads the row over lnt_words_if as it adds the closing partial sum,
and the words go straight into the integration record in the write-back
cycle, so they ride no pipeline stage at all.

Each slot's parity flips at every close, so two closes in a row never share a
row. A row is rewritten only by the second close after the one that wrote it,
a whole integration (at least one code period) later, while the closing
partial sum only has to pass the slot pipelines, wait in its 8-entry
partial-sum FIFO and pass lnt_dump's pipeline to reach the read. A restart or stop does not reset the parity, but
it can make the next close come early. The old generation's partial sums still
in flight are then dropped as stale before the read, so their rows are never
read. The bound checker lnt_words_chk asserts at every read that the row still
holds the words of the generation and epoch being closed.

Channel start and restart
-------------------------

A channel start comes from the host, from a handoff or from a restart. It runs
in a fixed order, because the old run of the channel may still have work in
flight anywhere along the path:

1. The slot is stopped. It no longer accumulates or pushes partial sums, and
   the channel generation is advanced.
2. We wait until lnt_dump and lnt_loop both report no operation in flight for
   the channel.
3. The loop and dump state of the channel is initialized and lnt_code_mem fills
   its three prefetch buffers for the start phase.
4. The staged context is committed in one write at the programmed start sample.
   That write replaces the slot's write-back in that round, clears the
   pending shadows, and makes the first sample load the accumulators.

Without the wait in step 2, a restart from satellite A to satellite B goes
wrong in two ways. The old run refills the prefetch buffers with A's code while
B's start phase is being loaded, and a record of A's last integration that is
still queued reaches lnt_loop after B's loop state has been initialized and
overwrites it. Partial sums, records and shadow writes that carry an old
generation are dropped and counted wherever they are met.

The start request carries the three staged words copied at the GO, from which
lnt_loop initializes its filters. The channel control interface shows the
sequencer the RUN, START_LATE and GEN fields of NCO_STATUS, and takes its stop
requests, one-cycle pulses that act exactly as a host STOP. When a stop pulse
and a host GO for the same channel meet in one cycle, we apply the stop first
and the GO second. The channel is then queued for the new start, and its
generation advances by two.

Code memory and prefetch
------------------------

The prefetch buffers hold 32 chips per channel and code and keep SRAM reads off
the sample path. Refills are a small load on the code SRAM port (about 6 million
reads per second of 400 million), and a buffer asks for a refill while 16 chips
are still left, which is more than 2,000 cycles of consumption even while a slew
runs at its top rate. Refills, acquisition reads and host code writes therefore
share one port with fixed priority, prefetch first, then acquisition, then
host.

The code phase only moves forward, because slews are made as rate offsets, so a
buffer does not need chips behind its window. A buffer that runs dry is an
error. The slot is accumulated with the last valid chip, the chip-underrun
counter increments and the dumps of the channel are flagged.


Integration and dump
====================

lnt_dump drains the three partial-sum FIFOs and adds half-epochs into the
channel's integration of N epochs (1 to 20). Integration state is held in a
1R1W RAM. Along the way it wipes off the secondary codes, the B1I NH code per
epoch and the B1C pilot secondary code per 10 epochs once its phase is known.
It keeps the early, prompt and late half-sums for the FLL and separately integrates the data
prompts over each symbol, the 20 ms B1I bit after NH sync and the 10 ms B1C data
symbol. B1I symbols are kept as complex sums, so data can be recovered
differentially in BPSK-like mode, where the B1I carrier phase is not tracked.

Only lnt_nco decides where an integration ends. It takes a new N from the
channel configuration only at a dump, aligns integrations to the bit edge after
bit sync, and marks the partial sum that closes an integration with a last flag.
lnt_dump closes the integration on that flag and does not count half-epochs
itself. If both units kept a count they would drift apart at the wrap of the
epoch counter. For example, with N = 7 the frame of 18,000 epochs is 7 x 2571 +
3 epochs long, so an integration that is aligned to the epoch count ends three
epochs after the last full one, where a counter of half-epochs would run on for
seven.

Completed integrations go into the dump queue of 32 records, which lnt_disc
drains. An integration that finds the queue full is dropped and counted, so the
queue never holds lnt_dump back. A symbol that cannot be handed on does, and a
long symbol stall ends in partial-sum FIFO overflow.

Each integration record carries the mode the channel was started in, the
secondary-code phases of its closing partial sum and the NCO words read from
lnt_nco for the closing partial sum. If that partial sum was lost at a full FIFO,
the integration runs on and takes the words of the partial sum that finally
closes it, so a record flagged LOST may report the words of its last part only.

The head of the dump queue goes to two consumers. lnt_disc always takes it, and
lnt_dma takes a copy as a dump record when ``CH_MODE.DUMP_REC_EN`` of the
channel is 1 as the entry reaches the head. The two take the entry once each,
in either order, and it leaves the queue when both are done. A start waits for
the channel's entries to leave the queue, so it also waits for the dump records
that lnt_dma has not yet taken. For example, a restart of channel 5 while
lnt_dma stalls is acknowledged by lnt_dump only after the stalled dump record
of channel 5 has been taken.

The sequencer writes ``DUMP_NH_PHASE`` and ``DUMP_SEC_PHASE`` through a port of
its own, without backpressure. A host write to the same register in the same
cycle wins, and either write applies at the channel's next dump, as a host
write always has.


Loop path
=========

Records flow from lnt_dump through lnt_disc and lnt_chan_seq to lnt_loop, which
writes the NCO shadows, one record per integration and in order for each
channel. The sequencer annotates each record with the state in which its
integration ran and decides whether the loop may commit. The unit documents
lnt_disc.rst, lnt_chan_seq.rst, lnt_loop.rst, lnt_meas.rst and lnt_dma.rst in
this folder describe the internals of these units.

Discriminators
--------------

lnt_disc takes one integration record at a time and computes, in about 12 CORDIC
issues:

* the PLL discriminator, four-quadrant on a known pilot and two-quadrant
  otherwise;
* the FLL discriminator from the cross and dot products of the two halves of
  each epoch, with a range of plus or minus 1 kHz;
* the one-epoch FLL discriminator from consecutive one-epoch integrations, with
  a range of plus or minus 250 Hz;
* the normalized E-L envelope (abs(E) - abs(L)) / (abs(E) + abs(L)), with the
  ratio done by linear vectoring;
* the coherent subcarrier discriminator, the angle of the B1I prompt
  (two-quadrant, eq. (10) in Section 3 of the reference paper);
* the non-coherent subcarrier discriminator, the angle of the B1I prompt minus
  the angle of the B1C prompt (two-quadrant), which is eq. (11) without the
  complex multiply;
* the magnitudes, the C/N0 estimate against the noise correlator, and the lock
  metrics.

In B1C modes the pilot prompt is the BOC(1,1) prompt plus 3/8 of the BOC(6,1)
prompt rotated onto it. Until the pilot secondary-code phase is known, the PLL
uses the two-quadrant discriminator.

Loop filters and NCO words
--------------------------

lnt_loop runs the FLL-aided third-order PLL, the carrier-aided second-order DLL
and the second-order subcarrier branch from microcode. Each channel has its
filter state in RAM and points at host-programmed coefficient profiles. A
profile holds the coefficients for one set of bandwidths and one integration
time, which firmware computes from the formulas in the specification. The NCO
words are formed as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 22 28 28

   * - Mode
     - B1C carrier word
     - B1I carrier word
     - Code word
   * - Joint coherent
     - PLL on the pilot prompt
     - B1C word x 109/110 - F_sc + subcarrier filter
     - F_tick + B1C word / 770 + DLL on B1I E-L
   * - BPSK-like B1I
     - PLL on the pilot prompt
     - B1C word x 109/110 - F_sc, subcarrier loop open
     - F_tick + B1C word / 770 + DLL on B1I E-L
   * - B1C pilot, B1C data plus pilot
     - PLL on the pilot prompt
     - Unused
     - F_tick + B1C word / 770 + DLL on pilot E-L
   * - Legacy B1I as BPSK(2)
     - Unused
     - Costas PLL on the B1I prompt
     - F_tick + (B1I word + F_sc) / 763 + DLL on B1I E-L

The constant factors are fixed-point constant multiplies. In pull-in of the
joint and BPSK-like modes the FLL and DLL run on the B1I prompt and E-L. The
BPSK(2) correlation has its zeros at plus and minus one tick, 1.5 times wider
than the BOC(1,1) main peak, and has no side peaks. The PLL moves to the pilot
once code lock is declared.

Shadow registers
----------------

Host and loop writes to an NCO go to the channel's shadow registers, and
the shadows apply only at the channel's next dump, the end of its current
coherent integration. Host updates that span several registers take effect
only with a final commit write, so a dump cannot apply half of them. Each
shadow write carries the channel generation, and a write with an old generation
is dropped and counted.

The engine reads the shadow at the dump sample and clears the pending flag in
the same cycle. A write that arrives in that cycle or later applies at the
following dump, because a set of the pending flag wins over the clear. An update
computed from integration k therefore runs from the dump that ends integration
k + 1. The loop filters are designed for this transport delay of one
integration (they carry the predicted phase over the integration that runs on
the old words), and the floating-point loop model has the same timing. An update
that misses its dump applies at the next one and increments the late-update
counter, which must stay at zero in normal operation.

Code corrections are never phase jumps. A slew is a signed code-rate offset of
at most half of LOOP_F_TICK (the nominal tick rate after reset), held for a
counted number of samples from a dump, so the phase stays continuous and only
moves forward, no extra epoch can appear, and the prefetch buffers keep up.
The one phase step in the design is the half-cycle carrier step of the
ambiguity check below, and it too applies only at a dump.

Load
----

The worst case is all 24 channels ending an integration in the same sample.
lnt_disc takes about 40 cycles and lnt_loop about 200 cycles per record, so the
queue drains in about 6,000 cycles (15 us), well inside the 0.5 ms half-epoch.
At 1 ms integrations the loop is busy about 1.5% of the time, which is why its
microcode can run plain sequential steps.


Modes and the channel sequencer
===============================

The mode is chosen per channel at run time: legacy B1I as BPSK(2), BPSK-like
B1I, B1C pilot alone, B1C data plus pilot, or joint coherent B1I/B1C. Joint and
B1C modes are acquired on the B1C pilot, because a B1I search cannot give the
10 ms B1C code phase. Legacy B1I is acquired on B1I.

lnt_chan_seq moves each channel through HANDOFF, PULL_IN and PLL_LOCK, and in
joint mode on through SC_ENABLE and AMBIGUITY to COHERENT. PULL_IN runs the FLL
and a wide DLL with one-epoch integrations, after a frequency-pull phase of an
FLL alone, and makes a programmed number of code corrections, each from E-L
averaged over a programmed number of epochs and applied as a slew. The
correction is needed because a second-order DLL at its top bandwidth of 5 Hz
alone takes about 430 ms to bring half a tick below T_s/2. The specification
gives an epoch budget per state, and the budgets add up to less than 400 epochs.

Bit sync runs alongside once the PLL is locked. The B1I NH phase is found by
matching sign changes against the 20 NH offsets, and the B1C data symbol edge
follows from the B1C code phase. In BPSK-like and joint modes the B1I prompt
phase is arbitrary while the subcarrier loop is open, so a sign change is taken
from the real part of the product of consecutive complex prompts,
Re(P_k conj(P_k-1)) < 0, rather than from the sign of one prompt, which fails
near quadrature.

Integrations longer than one epoch start only after bit sync and are aligned to
bit edges. In modes that track B1I data, N must divide 20 (1, 2, 4, 5, 10 or
20), because any other length straddles a bit edge and cancels on a bit flip. A
write of another N in those modes is refused with an error response. B1C pilot
modes take any N from 1 to 20 once the pilot secondary-code phase is known, and
a divisor of 10 before.

Secondary-code phase and half-cycle ambiguity
---------------------------------------------

The pilot secondary-code phase is written by the host, and it applies at a
dump. Because the PLL has been running the two-quadrant discriminator, its
carrier may sit half a cycle off. lnt_chan_seq therefore checks the sign of the
wiped pilot prompt over the next integrations and corrects a negative one with a
half-cycle carrier step at a dump. The step leaves the subcarrier delay
unchanged, since that delay is taken modulo T_s. Only then does the PLL switch
to the four-quadrant discriminator and are integrations longer than 10 epochs
allowed.

Loss of lock
------------

Loss of subcarrier lock in COHERENT drops the channel to BPSK-like tracking
(FALLBACK), and SC_ENABLE is retried after a dwell. Loss of carrier or code
lock raises a reacquisition request (REACQ). A pending bit per channel holds
requests until the acquisition queue has room, so 24 channels that lose lock
together are neither blocked nor dropped. Thresholds, dwell counts and retry
limits are registers, and any state change can raise an interrupt.

Handoff takes the confirmed acquisition result, which is the code phase and
Doppler at the first sample of its snapshot. lnt_loop propagates the phases to
the channel's start sample, and the channel starts as described above. Pull-in
must absorb a handoff error of plus or minus 500 Hz and half a tick.


Measurements
============

At the sample that carries the epoch flag, each engine writes the NCO state of
each slot (after that sample's update, about 270 bits with the frequency words)
into the engine's latch bank of 8 flop entries, in the slot's cycle. lnt_meas
reads the three banks into its RAM over the following rounds and then releases
them. Writing straight into a RAM instead would not work, because a single
64-bit port needs 13 rounds for 24 channels and later channels would be latched
on later samples. A new epoch that arrives before the banks are released, or
before the previous set has been written out, is counted as an overrun.

For each active channel lnt_meas then forms the code phase, the carrier cycle
counts with fractions, the Doppler words, C/N0, the lock flags and the combined
delay, and it pushes one record per channel to the measurement ring.

Combined delay
--------------

In units of T_s the code delay is c = 14 x (tick count + tick fraction), and the
subcarrier delay is s = frac(2 x (theta_C - theta_I) - 1/2), with the carrier
phases theta in cycles. The 1/2 removes the quarter cycle of the pilot's
quadrature convention. The combined delay is s + round(c - s) with ties rounded
up, so it is always within T_s/2 of the code delay. It is marked valid only in
COHERENT.

Because c includes the epoch count, the result is reduced modulo the
18,000-epoch frame of 18,000 x 28,644 T_s when the rounding crosses the wrap.
The frame length is not a power of two, so this is an explicit compare and
add. For example, with c = 0.2 and s = 0.9 we get round(-0.7) = -1 and a
combined delay of -0.1, which is reduced to 18,000 x 28,644 - 0.1. With c = 3.5
and s = 0 the tie rounds up to 4.0, which is exactly T_s/2 from the code delay.


Acquisition
===========

lnt_acq mixes the sample stream with a 32-bit NCO to the programmed center,
sums groups of five samples to 8 Msps and requantizes to 4-bit complex. The
center is the signal's baseband frequency with the same sign convention as the
tracking NCOs, so it is 0 for B1C and -14.322 MHz for B1I. A capture writes
32,768 samples (4.096 ms) into the snapshot SRAM and records the index of its
first sample.

A search replays the snapshot at one sample per cycle, for each Doppler bin and
each pass of 512 code hypotheses spaced half a tick apart (half a B1I chip, a
quarter of a B1C chip). Each cycle makes one Doppler wipe-off and shifts a
512-tap code register (with the BOC(1,1) sign for B1C) that feeds 512 complex
accumulators. Coherent blocks are 1 to 4 ms long. Their magnitudes are added
serially into a 512-entry non-coherent RAM while the next block runs. At
half-tick spacing the worst-case loss is 1 - 3/8 on the BOC(1,1) peak and 1/4
on B1I, where half a B1C chip would lose 12 dB and could pick a side
hypothesis. The bin spacing must not exceed 1/(2T) for a coherent block of T
(500 Hz at 1 ms, 125 Hz at 4 ms), and the registers refuse a wider one.

One bin and pass costs 32,768 cycles. A B1I search of 201 bins of 500 Hz takes
8 passes and about 0.13 s, and a B1C search takes 80 passes and about 1.3 s.

Peak test
---------

The search keeps a list of four separate peaks with their code phases and
Doppler bins. A new value that falls within plus or minus 3 hypotheses (1.5
ticks, which covers the BOC(1,1) side peaks) of a kept entry, in any Doppler
bin, replaces that entry only if it is larger. Otherwise it competes for a free
or the smallest entry. The second peak is the largest entry other than the
first, and the test is a multiply against the programmed ratio. Keeping one
entry per neighborhood matters because a strong peak spreads over neighboring
hypotheses and Doppler bins, and a plain list of the four largest values can be
filled by one peak, which hides the real second peak and lets a false detection
through.

Because a result ages by the Doppler error times the search time (up to 0.4
tick for a B1C search), a detection is confirmed by a narrow search on a fresh
snapshot (a few bins around the peak, one pass) before handoff. This bounds the
handoff error to about 0.3 tick and 250 Hz. Requests from the host and from
lnt_chan_seq queue in a 4-entry FIFO and run in order.


Registers, DMA and interrupts
=============================

lnt_regs holds the global registers, the per-channel configuration (mode, code
table entries, N, E-L spacings, profiles, tag) and the counters and
interrupts. It forwards the other accesses over lnt_reg_if to the unit that
owns the window, which gives the host windows into the coefficient profiles,
the acquisition registers, the histogram, the code and secondary-code memories
and the channel contexts. Refused accesses get SLVERR and are counted.

lnt_dma formats records into 64-bit words in a 1,024-entry record FIFO and
writes two rings in system memory, one for measurements and one for symbols and
optional full dump records. The worst burst during an 800-cycle stall of the
AXI4 master (24 dump, symbol and measurement records each) is 504 words with
the formats the specification fixes, and the FIFO keeps twice that. Each ring has a base, a size, a hardware write pointer and a host
read pointer. A full ring drops the record and counts it, and a write response
error stops that ring and raises an interrupt until the host clears it.

The interrupt is the OR of the enabled sticky status bits, which are cleared by
writing one.


Memories
========

.. list-table::
   :header-rows: 1
   :widths: 28 16 28 28

   * - Memory
     - Size
     - Macro (ASAP7)
     - Port use
   * - Code SRAM
     - 65,536 x 32
     - 32 x fakeram7_2048x39
     - One port for prefetch, acquisition and host
   * - Secondary-code SRAM
     - 4,096 x 32
     - 2 x fakeram7_2048x39
     - One port for lnt_dump and host (63 codes of 1,800 chips)
   * - Acquisition snapshot
     - 8,192 x 32
     - 4 x fakeram7_2048x39
     - Capture, then replay
   * - Acquisition non-coherent sums
     - 512 x 32
     - fakeram7_256x32 or a register file
     - Read-modify-write
   * - Integration state, loop state, measurement RAM, record FIFO
     - up to 64 Kbit each
     - fakeregfile_128x64
     - 1R1W
   * - NCO contexts
     - 8 x 719 per lane, three lanes
     - flops, 8 x 360 and 8 x 359 per lane
     - 1R1W, slot pipeline and host
   * - NCO live snapshots
     - 120 x 64
     - fakeregfile_128x64
     - 1R1W, written after each NCO_B1C_PHASE read, read by the other live
       registers
   * - NCO words of each integration
     - 16 x 247 per lane, three lanes
     - flops
     - 1R1W, written at the close, read by lnt_dump
   * - Epoch latch banks, accumulators, prefetch buffers, sequencer state
     - under 4,096 bits per array
     - flops
     -

The RAM wrappers map arrays over 4,096 bits to macros and keep smaller
arrays in flops.
The wrappers take the macro view when the define LNT_RAM_MACROS is set, as
make synth does. Every other build, simulation and proofs included, takes the
flop model.


Errors and counters
===================

Each kind of loss has a counter that the host can read and clear, and a sticky
status bit that can raise the interrupt. The targets require the loss counters
to read zero.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Counter
     - Unit
     - Counted event
   * - FIFO_OVERFLOW
     - lnt_smp_in
     - A captured sample met a full FIFO and was dropped
   * - SAMPLE_GAP
     - lnt_smp_in
     - Samples were lost to an overflow or to a sample-domain reset
   * - CHIP_UNDERRUN
     - lnt_code_mem
     - A prefetch buffer ran dry
   * - PSUM_OVERFLOW
     - lnt_corr
     - A partial sum met a full partial-sum FIFO
   * - DUMPQ_OVERFLOW
     - lnt_dump
     - An integration record met a full dump queue
   * - LATE_UPDATE
     - lnt_nco
     - A shadow update missed its dump
   * - STALE_DROP
     - lnt_nco, lnt_dump, lnt_loop
     - Work with an old channel generation was dropped
   * - MEAS_OVERRUN
     - lnt_meas
     - A measurement epoch came before the previous one was written out
   * - RECFIFO_OVERFLOW
     - lnt_dma
     - A record met a full record FIFO
   * - MEAS_RING_FULL, SYM_RING_FULL
     - lnt_dma
     - A record was dropped at a full ring
   * - DMA_RESP_ERR
     - lnt_dma
     - A write response reported an error
   * - BLANKED
     - lnt_smp_in
     - A sample was blanked (not a loss)
   * - REG_REFUSED
     - lnt_regs
     - A register access got SLVERR
   * - ACQ_REFUSED
     - lnt_acq
     - An acquisition request was refused
