=========================================
Lenticular-GNSS interface specification
=========================================

.. contents::
   :local:
   :depth: 2

Overview
========

Lenticular-GNSS is a 24-channel BDS-3 B1 tracking baseband. It takes one
complex zero-IF stream of 40 Msps centered on f_B1 = 1575.42 MHz and tracks,
per channel, the B1I signal as BPSK(2) at -14.322 MHz and the B1C pilot
BOC(1,1) at 0 Hz, either alone or jointly, following the reference paper on
coherent processing of the BDS-3 B1I and B1C signals (Section 3). Each channel
has two carrier NCOs, one code NCO and nine complex correlators. Per-channel
FLL, PLL, DLL and subcarrier loops close on chip, and a sequencer takes each
channel from acquisition to coherent tracking. A shared search engine acquires
new signals from a 4 ms snapshot. Measurements, symbols and optional dump
records reach system memory by DMA.

This document covers what is seen at the ports and registers of the whole
block. The reference model and the tests are written from it, so it gives each
number and rule needed to predict a port or register value. Where an outcome is
left open on purpose, the text says so. Units that are not built yet are listed
in the README, and their register windows answer all accesses with SLVERR.

Conventions
===========

These conventions hold throughout the document.

* The sample rate is fs = 40 MHz and f0 = 1.023 MHz. A tick is 1/(2 f0), which
  is one B1I chip and half a B1C chip. An epoch is 2,046 ticks (1 ms) and a
  half-epoch is 1,023 ticks. The subcarrier chip is T_s = 1/(2 f_sc) with
  f_sc = 14 f0 = 14.322 MHz, so one tick is exactly 14 T_s.
* A carrier phase is an unsigned 32-bit fraction of a cycle (2^32 is one
  cycle). A carrier frequency word W is a signed 32-bit number of 2^-32 cycles
  per sample, so one word LSB is 0.0093132 Hz and 1 Hz is 107.3741824 LSBs.
  A code frequency word is an unsigned 32-bit number of 2^-32 ticks per sample.
* Every frequency is a baseband frequency. An NCO of word W wipes a sample x
  by multiplying it with exp(-j 2 pi theta), so a signal at +W stops rotating.
* ``>>>`` is an arithmetic (sign-preserving) right shift, which rounds toward
  minus infinity. ``round(x)`` means ``floor(x + 1/2)``, so ties go up.
  ``mod`` always returns a value in [0, m).
* A code chip of logic 0 stands for +1 and logic 1 for -1.
* Multi-bit values in registers and records are two's complement where they are
  called signed and little-endian in memory.

Clocks and resets
=================

The block has two clocks. ``clk_smp`` is the front end's 40 MHz sample clock
and ``clk_core`` is the 400 MHz core clock. The core clock must be
frequency-locked to ten times the sample clock, since both come from
the receiver's reference oscillator. Their phase is arbitrary and may wander.
An asynchronous FIFO carries samples from the sample domain to the core domain,
and the core handles one sample in each round of ten core cycles. Everything
except the sample input and ``time_mark`` runs on ``clk_core``.

Each domain has its own reset (``rst_smp_n``, ``rst_core_n``). Both are active
low and synchronous. A reset is taken at each rising edge of its clock at
which it is low, so one cycle is enough, and the clock must run during reset.
The reset of one domain can be asserted and released at any time with the other
domain running.

.. list-table:: Reset of one domain alone
   :header-rows: 1
   :widths: 18 41 41

   * - Reset
     - Sample domain
     - Core domain
   * - ``rst_smp_n`` low
     - ``smp_i``, ``smp_q`` and ``meas_epoch`` are ignored and ``time_mark``
       is low. The sample counter of the time mark restarts at 0 and any
       armed time mark is disarmed.
     - Delivery of samples stops. When the sample domain leaves reset the FIFO
       is flushed by the request and acknowledge handshake (``STATUS.SMP_FLUSHING``
       is set while it runs). If samples were flowing when the sample reset
       began (``STATUS.SMP_READY`` was 1), counter SAMPLE_GAP increments once
       and the first sample delivered afterwards carries the gap flag. No gap
       is counted at power-up. The sample index keeps counting from its
       old value. Channels simply see no samples during the gap.
   * - ``rst_core_n`` low
     - The write side stops writing and waits for the flush handshake. Any
       armed time mark is disarmed. The time-mark sample counter keeps running.
     - All core registers, counters, channels, queues and records return to their
       reset value. All AXI4-Lite ready and valid outputs, ``m_axi_awvalid``,
       ``m_axi_wvalid``, ``m_axi_bready`` and ``irq`` are low. After reset the
       FIFO is flushed, no gap is counted and the sample index restarts at 0.
       This holds also when the core reset falls inside a sample reset:
       SAMPLE_GAP stays 0 and no gap is flagged.

No port accepts a transfer while the logic behind it is in reset. The AXI4-Lite
ready outputs are low for as long as ``rst_core_n`` is low, and they may rise
in the first cycle after its release. An access that starts in that first
cycle must complete normally. The sample inputs are ignored during a sample
reset. The AXI4 master starts no burst during a core reset, and bursts that
were in flight when the core reset was asserted are abandoned, so the
interconnect must be reset with the core domain.

``STATUS.SMP_READY`` is 1 when the sample domain is out of reset and the flush
has finished, which is when samples flow again.

Ports
=====

The top level ``lnt_top`` has flat ports. All AXI signals follow the AMBA AXI4
and AXI4-Lite protocols.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 26 7 8 12 47

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk_smp``
     - in
     - 1
     -
     - Sample clock, 40 MHz.
   * - ``rst_smp_n``
     - in
     - 1
     - ``clk_smp``
     - Sample-domain reset, synchronous, active low.
   * - ``smp_i``, ``smp_q``
     - in
     - 8
     - ``clk_smp``
     - One complex sample per clock, 2 to 8 significant bits, LSB-aligned,
       two's complement or sign-magnitude (``SMP_CFG``).
   * - ``meas_epoch``
     - in
     - 1
     - async
     - Measurement epoch from the SoC timebase. Must stay high and then low
       for at least two ``clk_smp`` periods each.
   * - ``time_mark``
     - out
     - 1
     - ``clk_smp``
     - One-period pulse at a programmed sample count.
   * - ``clk_core``
     - in
     - 1
     -
     - Core clock, 400 MHz, frequency-locked to ten times ``clk_smp``.
   * - ``rst_core_n``
     - in
     - 1
     - ``clk_core``
     - Core-domain reset, synchronous, active low.
   * - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr[19:0]``,
       ``s_axil_awprot[2:0]``
     - in/out
     -
     - ``clk_core``
     - AXI4-Lite write address. ``awprot`` is ignored.
   * - ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_wdata[31:0]``,
       ``s_axil_wstrb[3:0]``
     - in/out
     -
     - ``clk_core``
     - AXI4-Lite write data.
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp[1:0]``
     - out/in
     -
     - ``clk_core``
     - AXI4-Lite write response, OKAY (00) or SLVERR (10).
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr[19:0]``,
       ``s_axil_arprot[2:0]``
     - in/out
     -
     - ``clk_core``
     - AXI4-Lite read address. ``arprot`` is ignored.
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata[31:0]``,
       ``s_axil_rresp[1:0]``
     - out/in
     -
     - ``clk_core``
     - AXI4-Lite read data and response.
   * - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awid[3:0]``,
       ``m_axi_awaddr[39:0]``, ``m_axi_awlen[7:0]``, ``m_axi_awsize[2:0]``,
       ``m_axi_awburst[1:0]``, ``m_axi_awcache[3:0]``, ``m_axi_awprot[2:0]``
     - out/in
     -
     - ``clk_core``
     - AXI4 write address. ``awid`` is the ring number, ``awsize`` is 3
       (8 bytes), ``awburst`` is INCR and ``awlen`` is at most 15.
       ``awcache`` and ``awprot`` come from ``DMA_AXI_CFG``.
   * - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata[63:0]``,
       ``m_axi_wstrb[7:0]``, ``m_axi_wlast``
     - out/in
     -
     - ``clk_core``
     - AXI4 write data. ``wstrb`` is always 8'hFF.
   * - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid[3:0]``,
       ``m_axi_bresp[1:0]``
     - in/out
     -
     - ``clk_core``
     - AXI4 write response. ``bready`` is high whenever the core is out of
       reset.
   * - ``irq``
     - out
     - 1
     - ``clk_core``
     - Level interrupt, registered.

The master has write channels only. It uses AXI IDs 0 and 1
and may have several bursts outstanding, with responses in any order between
the two IDs and in order within one ID.

Sample input
============

A sample is captured at each rising edge of ``clk_smp`` when the sample domain
is out of reset. The raw 8-bit values cross to the core domain through the
FIFO, and the processing steps below run on the core side, one delivered
sample at a time. Register writes to ``SMP_CFG`` and ``SMP_BLANK`` take effect
from the next sample processed.

Format conversion
-----------------

With b = ``SMP_CFG.BITS`` (2 to 8), each component x of a raw sample becomes a
signed 8-bit value v. Bits of x above bit b-1 are ignored.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Format
     - Value
   * - Two's complement
     - ``v = signed(x[b-1:0]) * 2^(8-b)``
   * - Sign-magnitude
     - ``s = x[b-1]``, ``m = x[b-2:0]``,
       ``a = m * 2^(8-b) + (b < 8 ? 2^(7-b) : 0)``, ``v = s ? -a : a``

For example, with b = 3 in sign-magnitude the codes 3'b011 and 3'b111 give
+112 and -112, and with b = 3 in two's complement the code 3'b100 gives -128.

Histogram
---------

While ``SMP_HIST_CFG.HIST_EN`` is 1, each delivered sample adds one count for
its I value and one for its Q value, taken after conversion and before DC
removal, to bin ``min(|v| >> 3, 15)``. A window is 2^W delivered samples with
W = ``SMP_HIST_CFG.WINDOW``. At the end of a window the 16 counts are copied to
``SMP_HIST_BIN0`` to ``SMP_HIST_BIN15``, ``SMP_HIST_SEQ`` increments, IRQ
status bit HIST_READY is set and counting restarts from zero. A write to
``SMP_HIST_CFG`` restarts the window with all counts at zero and leaves the
bins and the sequence number alone. The sample in process at the write is not
counted, and a window it would have closed does not close. Blanked samples are counted like any other.

DC removal
----------

While ``SMP_CFG.DC_EN`` is 1, each component has a signed 32-bit accumulator A
and k = ``SMP_CFG.DC_SHIFT``.

::

   e = (A + 2^(k-1)) >>> k
   y = clamp(v - e, -128, 127)
   A = A + v - e            (unless the sample is blanked, below)

A wraps modulo 2^32. While DC_EN is 0, y = v and A is held at zero.
``SMP_DC_EST`` reads the estimates e of both components computed from the
present accumulators, which are the values the next sample will use.

Pulse blanking
--------------

While ``SMP_CFG.BLANK_EN`` is 1, the blanker keeps a hold counter H.

::

   mag = max(|y_I|, |y_Q|)
   if mag > THRESH:      blanked, H = HOLD
   else if H != 0:       blanked, H = H - 1
   else:                 not blanked

THRESH and HOLD are ``SMP_BLANK`` fields. A blanked sample leaves with I = Q = 0
and the blank flag set, does not update the DC accumulators and increments
counter BLANKED. While BLANK_EN is 0, H is held at zero. Blanked samples still
advance the channels, so they count as zero signal, not as missing samples.

Sample index and flags
----------------------

A delivered sample carries:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - index
     - 48-bit count of samples delivered since the core reset. The first is 0.
       A dropped or flushed sample does not advance it.
   * - epoch
     - Measurement epoch flag (below).
   * - blank
     - The sample was blanked.
   * - gap
     - One or more samples were lost just before this one.

Reading ``SMP_INDEX_LO`` returns the low half of the index of the next sample
to be delivered and latches the high half, which a following read of
``SMP_INDEX_HI`` returns.

The slot scheduler takes one sample in each round whether or not any channel
runs, so samples always flow while both domains are out of reset and the flush
has finished. The acquisition engine sees the same stream.

Measurement epoch
-----------------

``meas_epoch`` is sampled at each ``clk_smp`` edge by a two-flop
synchronizer, followed by a rising-edge detector. If the first synchronizer
flop first samples it high at edge k, the epoch flag rides with the sample
captured at edge k+2. If that sample is dropped at a full FIFO, the flag moves
to the next sample written. ``meas_epoch`` is ignored during a sample reset and
while the FIFO is being flushed, so an epoch flag on a sample captured during
a flush is lost. A level that is already high when the sample reset ends is not
an edge, and ``meas_epoch`` must be seen low once before the next epoch counts.
Because the input is asynchronous, the edge at which it is first seen is
uncertain by one sample.

FIFO, overflow and flush
------------------------

The FIFO holds 16 entries of the raw inputs plus an epoch bit and an overflow
bit. A captured sample that meets a full FIFO is dropped and the next entry
written carries the overflow bit. When an entry with the overflow bit is
delivered, counters FIFO_OVERFLOW and SAMPLE_GAP each increment by one and the
sample carries the gap flag. With the clocks locked, the FIFO does not overflow.

When either domain is in reset, the other side stops. Leaving reset starts a
request and acknowledge handshake between the domains that empties the FIFO
before samples flow again (``STATUS.SMP_FLUSHING`` is 1 meanwhile). Samples
captured while the handshake runs are discarded with their epoch flags,
including the one captured at the first edge out of a sample reset, so the
first sample delivered afterwards is a later capture. Samples already in the
FIFO when a sample reset begins may still be delivered while the reset crosses
to the core domain, at most the 16 entries of the FIFO. The gap rules of a
reset are in `Clocks and resets`_.

The gap flag of the sample path is also kept as IRQ status bit 1 (SAMPLE_GAP).
Measurement records carry that bit until the host clears it.

Time mark
---------

The sample domain counts captured samples in a 48-bit counter S. The first
sample captured after the sample reset is released (at the first edge at which
``rst_smp_n`` is sampled high) is 0. Samples captured during a flush count too.

The host writes the compare value T to ``SMP_TMARK_LO`` and ``SMP_TMARK_HI`` and
then writes 1 to ``SMP_TMARK_CTRL.ARM``. The value crosses to the sample domain
by a request and acknowledge handshake, during which ``SMP_TMARK_CTRL.BUSY``
reads 1. An ARM write while BUSY is 1, or while ``STATUS.SMP_READY`` is 0, is
refused. Once armed (``ARMED`` reads 1),
``time_mark`` rises at the edge that captures sample S = T and falls one edge
later. The mark then disarms and IRQ status bit TIME_MARK is set in the core
domain. A compare value already passed fires only after S wraps. Arming again
while armed replaces the compare value. A reset of either domain disarms the
time mark, and after a sample reset the host must program it again because S
restarts.

Register access
===============

AXI4-Lite rules
---------------

The slave has 32-bit data and a 20-bit byte address. Registers are 32 bits
wide at a 4-byte aligned address.

* The response is OKAY or SLVERR. An access answered with SLVERR has no effect,
  and its read data is 0. SLVERR is returned for an unmapped address, an
  address that is not 4-byte aligned, write strobes other than 4'b1111, a write
  to a read-only register, a value that the register refuses (listed per
  register below) and an access to a unit that is not built. Each SLVERR
  increments counter REG_REFUSED.
* A write whose value is refused changes no field of the register, including
  fields that were in range.
* AW and W are accepted independently and in either order. A write executes
  once both are held.
* Accesses execute one at a time. When a read and a write are both waiting, the
  older executes first, where a write becomes waiting when its second half (AW
  or W) is accepted. If they became waiting in the same cycle, the write goes
  first, so the read returns the value just written. An access also waits until
  the host has taken the response of the access before it on the same channel.
* A write to the code SRAM or the secondary-code SRAM is the one exception. The
  code memory takes it and holds it until it gets the SRAM port, which takes at
  most 11 core cycles (`Host access and prefetch`_). Reads execute meanwhile,
  and the write response is sent once the write has had the port. A read of an
  SRAM word waits for the held write, so it returns the value written, and a
  read of ``CODE_STATUS`` meanwhile reads HOST_WAITING as 1. The next write
  executes after the host has taken the write response.
* An access executes in at most 64 core cycles, not counting cycles in which
  the host holds ``bready`` or ``rready`` low.
* Field bits that a register does not define are ignored on write and read as
  zero.
* Reads of write-only trigger registers return 0 with OKAY.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RW
     - Read and write.
   * - RO
     - Read only. A write is refused.
   * - W1C
     - Read. Writing 1 to a bit clears it, writing 0 has no effect.
   * - WO
     - Write-only trigger. Reads return 0.
   * - CLR
     - Read only value, and any write clears it to zero (OKAY).

Address map
-----------

Each unit decodes its window. An address in a window that no register or
memory word occupies is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Window
     - Addresses
     - Contents
   * - Global
     - 0x00000-0x00FFF
     - Identification, control, interrupts, counters
   * - Sample input
     - 0x01000-0x01FFF
     - Format, DC removal, blanking, histogram, sample index, time mark
   * - Channel configuration
     - 0x02000-0x022FF
     - 24 blocks of 0x20 bytes
   * - Code memory control
     - 0x03000-0x03FFF
     - Code table, secondary-code table, status
   * - Integrate and dump
     - 0x04000-0x04FFF
     - NH code, dump queue, secondary and NH phases
   * - Discriminators
     - 0x05000-0x05FFF
     - C/N0 offset, lock filter
   * - Loop filters
     - 0x06000-0x06FFF
     - 8 profiles of 0x40 bytes, frequency constants
   * - Channel sequencer
     - 0x07000-0x07FFF
     - Thresholds, dwell counts, per-channel command, state and events
   * - Measurements
     - 0x08000-0x08FFF
     - Measurement control and status
   * - Acquisition
     - 0x09000-0x09FFF
     - Request registers, queue status, result FIFO
   * - DMA
     - 0x0A000-0x0AFFF
     - Two rings of 0x40 bytes, AXI settings
   * - NCO
     - 0x10000-0x117FF
     - 24 blocks of 0x100 bytes
   * - Code SRAM
     - 0x40000-0x7FFFF
     - 65,536 words
   * - Secondary-code SRAM
     - 0x80000-0x83FFF
     - 4,096 words

Addresses 0x0B000-0x0FFFF, 0x11800-0x3FFFF and 0x84000-0xFFFFF are unmapped.
In the tables below, the address of a per-channel register is given for
channel c (0 to 23), and a reset value of "-" means the register is volatile.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x00000
     - ID
     - RO
     - 0x4C4E5447
     - Block identifier.
   * - 0x00004
     - VERSION
     - RO
     - 0x00010000
     - Version 1.0.
   * - 0x00008
     - CAPS
     - RO
     - 0x00008318
     - ``[7:0]`` CHANNELS = 24, ``[11:8]`` ENGINES = 3, ``[15:12]`` SLOTS = 8.
   * - 0x00010
     - CTRL
     - RW
     - 0
     - ``[0]`` TRACK_EN, ``[1]`` ACQ_EN, ``[2]`` DMA_EN.
   * - 0x00014
     - STATUS
     - RO
     - \-
     - ``[0]`` SMP_READY, ``[1]`` SMP_FLUSHING.
   * - 0x00018
     - SCRATCH
     - RW
     - 0
     - Free for software.
   * - 0x00020
     - IRQ_STATUS
     - W1C
     - 0
     - ``[14:0]`` one bit per counter, ``[22:16]`` events (below).
   * - 0x00024
     - IRQ_ENABLE
     - RW
     - 0
     - Same bit positions as IRQ_STATUS.
   * - 0x00028
     - IRQ_PENDING
     - RO
     - 0
     - IRQ_STATUS AND IRQ_ENABLE.
   * - 0x00100 + 4n
     - COUNTER(n)
     - CLR
     - 0
     - Counter n, 0 to 15 (below).

``CTRL.TRACK_EN`` enables the channels. While it is 0, a start (``NCO_START``
GO) is refused and a handoff waits. Clearing it acts as a STOP on every
channel: running and starting channels stop, and every channel's acquisition
request (pending, queued or running) and waiting handoff is withdrawn, so the
sequencer returns to IDLE also for channels that were already stopped. ``CTRL.ACQ_EN`` enables the acquisition
engine. While it is 0, no new search begins, a running search finishes and
queued requests wait. ``CTRL.DMA_EN`` enables record output. While it is 0,
records are discarded before the record FIFO without being counted, and words
already in the FIFO are still written.

Counters are 32 bits, count events and saturate at 0xFFFFFFFF. A write of any
value clears a counter. If an increment arrives in the cycle of the clear, the
counter ends up holding that increment. An increment, even of a saturated
counter, sets the IRQ status bit of the same number. Counter 15 is reserved,
reads 0 and does not set its status bit.

.. list-table:: Counters and counter status bits
   :header-rows: 1
   :widths: 6 22 72

   * - n
     - Name
     - Counts
   * - 0
     - FIFO_OVERFLOW
     - Sample FIFO overflows seen at the core side (one per gap, not per lost
       sample).
   * - 1
     - SAMPLE_GAP
     - Sample gaps of any cause. The status bit is also the gap flag of the
       measurement records.
   * - 2
     - CHIP_UNDERRUN
     - Slot samples for which a prefetch buffer did not hold a needed chip.
   * - 3
     - PSUM_OVERFLOW
     - Partial sums dropped at a full partial-sum FIFO.
   * - 4
     - DUMPQ_OVERFLOW
     - Integrations dropped at a full dump queue.
   * - 5
     - LATE_UPDATE
     - Loop updates that missed the dump they were computed for.
   * - 6
     - STALE_DROP
     - Partial sums, integrations, loop requests, shadow writes and commits
       dropped for a generation mismatch (sum of all sources). A loss of
       lock counts nothing (`Channel sequencer`_).
   * - 7
     - MEAS_OVERRUN
     - Measurement epochs ignored because the previous one was still being
       processed.
   * - 8
     - RECFIFO_OVERFLOW
     - Records dropped at a full record FIFO.
   * - 9
     - MEAS_RING_FULL
     - Records dropped by ring 0 (full, or stopped by an error).
   * - 10
     - SYM_RING_FULL
     - Records dropped by ring 1 (full, or stopped by an error).
   * - 11
     - DMA_RESP_ERR
     - AXI4 write responses other than OKAY.
   * - 12
     - BLANKED
     - Blanked samples.
   * - 13
     - REG_REFUSED
     - AXI4-Lite accesses answered with SLVERR.
   * - 14
     - ACQ_REFUSED
     - Acquisition pushes refused.

.. list-table:: Event status bits
   :header-rows: 1
   :widths: 6 20 74

   * - Bit
     - Name
     - Set when
   * - 16
     - HIST_READY
     - A histogram window ends.
   * - 17
     - TIME_MARK
     - The time mark fires.
   * - 18
     - MEAS_EPOCH
     - A measurement epoch is latched.
   * - 19
     - CHAN_EVENT
     - A channel sets an event bit that its ``SEQ_CH_EVENT_EN`` enables.
   * - 20
     - ACQ_DONE
     - A host search result enters the result FIFO.
   * - 21
     - MEAS_RING_THR
     - A write-pointer advance leaves ring 0 at or above its threshold.
   * - 22
     - SYM_RING_THR
     - A write-pointer advance leaves ring 1 at or above its threshold.

Status bits are sticky until cleared by writing 1. If a bit is set and cleared
in the same cycle, it stays set. ``irq`` is the registered OR of IRQ_STATUS AND
IRQ_ENABLE, so it follows a change one cycle later.

Sample input registers
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 17 8 12 53

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x01000
     - SMP_CFG
     - RW
     - 0x00000C08
     - ``[3:0]`` BITS, 2 to 8. ``[4]`` SIGN_MAG. ``[5]`` DC_EN.
       ``[6]`` BLANK_EN. ``[12:8]`` DC_SHIFT, 4 to 20.
   * - 0x01004
     - SMP_BLANK
     - RW
     - 0x000000FF
     - ``[7:0]`` THRESH. ``[31:16]`` HOLD.
   * - 0x01008
     - SMP_HIST_CFG
     - RW
     - 0x00000010
     - ``[4:0]`` WINDOW, 4 to 24. ``[8]`` HIST_EN.
   * - 0x0100C
     - SMP_HIST_SEQ
     - RO
     - 0
     - Completed windows, wraps at 2^32.
   * - 0x01010
     - SMP_DC_EST
     - RO
     - 0
     - ``[15:0]`` e of I, ``[31:16]`` e of Q, each the low 16 bits of the
       estimate.
   * - 0x01014
     - SMP_STATUS
     - RO
     - \-
     - ``[0]`` READY, ``[1]`` FLUSHING (same as STATUS).
   * - 0x01018
     - SMP_INDEX_LO
     - RO
     - 0
     - Index bits 31:0 of the next sample. Latches bits 47:32.
   * - 0x0101C
     - SMP_INDEX_HI
     - RO
     - 0
     - ``[15:0]`` latched index bits 47:32.
   * - 0x01020
     - SMP_TMARK_LO
     - RW
     - 0
     - Compare value bits 31:0.
   * - 0x01024
     - SMP_TMARK_HI
     - RW
     - 0
     - ``[15:0]`` compare value bits 47:32.
   * - 0x01028
     - SMP_TMARK_CTRL
     - RW
     - 0
     - ``[0]`` ARM, write 1 to arm, reads 0, refused while BUSY. ``[1]`` BUSY
       (RO). ``[2]`` ARMED (RO). A write with ARM = 0 has no effect.
   * - 0x01040 + 4n
     - SMP_HIST_BIN(n)
     - RO
     - 0
     - Count of bin n (0 to 15) in the last completed window.

Channel configuration registers
-------------------------------

Each channel c has a block at 0x02000 + 0x20 c. Offsets 0x14 to 0x1C of a
block are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 12 50

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x02000 + 0x20c
     - CH_MODE
     - RW
     - 0x00000100
     - ``[2:0]`` MODE, 0 to 5 (6 and 7 refused). ``[12:8]`` EPOCHS, the
       integration length N, 1 to 20. In modes 1, 2 and 5, N must be 1, 2, 4,
       5, 10 or 20. ``[16]`` DUMP_REC_EN. ``[17]`` SYM_EN.
   * - 0x02004 + 0x20c
     - CH_SPACING
     - RW
     - 0x00000408
     - ``[4:0]`` B1I E-L spacing in 1/16 B1I chip, 1 to 24. ``[12:8]`` B1C
       pilot E-L spacing in 1/16 B1C chip, 1 to 8.
   * - 0x02008 + 0x20c
     - CH_CODES
     - RW
     - 0
     - Code-table entries: ``[5:0]`` B1I, ``[13:8]`` PILOT, ``[21:16]`` DATA,
       and secondary-table entry ``[29:24]`` SEC.
   * - 0x0200C + 0x20c
     - CH_PROFILE
     - RW
     - 0
     - Loop profiles: ``[2:0]`` PULLIN, ``[6:4]`` LOCK, ``[10:8]`` COHERENT,
       ``[14:12]`` FREQ (the frequency-pull phase at the start of PULL_IN).
   * - 0x02010 + 0x20c
     - CH_TAG
     - RW
     - 0
     - ``[7:0]`` host tag copied into records (for example the PRN).

The modes are 0 (off), 1 (legacy B1I as BPSK(2)), 2 (BPSK-like B1I), 3 (B1C
pilot), 4 (B1C data plus pilot) and 5 (joint coherent B1I and B1C). A write to
CH_MODE is checked as a whole, so a write that sets mode 5 with N = 8 is
refused, and so is N = 0. The B1C spacing stops at half a chip because above
2/3 chip E and L would sit beyond the zeros of the BOC(1,1) main peak.

MODE, CH_SPACING, CH_CODES and CH_PROFILE are taken by the channel at its next
start. EPOCHS is taken at the channel's next dump (`Integration`_).
DUMP_REC_EN, SYM_EN and CH_TAG apply to records formed after the write.

Code memory registers
---------------------

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 8 52

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x03000 + 8e
     - CODE_ENTRY_BASE(e)
     - RW
     - 0
     - ``[15:0]`` first word of code entry e (0 to 63) in the code SRAM.
   * - 0x03004 + 8e
     - CODE_ENTRY_LEN(e)
     - RW
     - 0
     - ``[13:0]`` length in chips: 0 (unused), 2046 or 10230. Other values
       refused.
   * - 0x03200 + 8e
     - SEC_ENTRY_BASE(e)
     - RW
     - 0
     - ``[11:0]`` first word of secondary entry e (0 to 63) in the
       secondary-code SRAM.
   * - 0x03204 + 8e
     - SEC_ENTRY_LEN(e)
     - RW
     - 0
     - ``[10:0]`` length in chips: 0 (unused) or 1800. Other values refused.
   * - 0x03400
     - CODE_STATUS
     - RO
     - \-
     - ``[0]`` ACQ_READING, the acquisition engine is reading a code.
       ``[1]`` HOST_WAITING, a host SRAM access waits for the port. The
       host can see it set while a write waits, because reads execute
       meanwhile (`AXI4-Lite rules`_).
   * - 0x40000 + 4w
     - CODE_RAM(w)
     - RW
     - \-
     - Code SRAM word w, 0 to 65,535.
   * - 0x80000 + 4w
     - SEC_RAM(w)
     - RW
     - \-
     - Secondary-code SRAM word w, 0 to 4,095.

The SRAMs are not cleared by reset. Software must load a code before a
channel or a search uses it.

Integrate and dump registers
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 12 48

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x04000
     - DUMP_NH_CODE
     - RW
     - 0x00072B20
     - ``[19:0]`` the 20-chip NH code, chip k in bit k. The reset value is the
       BDS B1I D1 NH code.
   * - 0x04004
     - DUMP_QUEUE_LEVEL
     - RO
     - 0
     - ``[5:0]`` integrations waiting in the dump queue, 0 to 32.
   * - 0x04100 + 4c
     - DUMP_SEC_PHASE(c)
     - RW
     - 0
     - ``[10:0]`` OFFSET, 0 to 1799, larger values refused. ``[31]``
       VALID.
   * - 0x04200 + 4c
     - DUMP_NH_PHASE(c)
     - RW
     - 0
     - ``[4:0]`` OFFSET, 0 to 19, larger values refused. ``[31]`` VALID.

A phase register holds the value that will apply from the channel's next dump
(`Secondary-code wipe-off`_). The sequencer writes the same registers when it
finds or clears a phase.

Discriminator registers
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 10 52

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x05000
     - DISC_CN0_SCALE
     - RW
     - 0
     - ``[15:0]`` signed offset in 1/256 dB added to each C/N0 estimate.
   * - 0x05004
     - DISC_LOCK_FILTER
     - RW
     - 0x00000004
     - ``[3:0]`` SHIFT, the smoothing shift SH of C/N0 and the lock metrics,
       1 to 10. Other values are refused.

The discriminators read these registers as they handle each integration, so a
write applies from the next integration handled after it, which may be one
whose dump came before the write.

Loop filter registers
---------------------

Profile p (0 to 7) has a block at 0x06000 + 0x40 p. Offsets 0x28 to 0x3C of a
block, and 0x06200 to 0x063FF, are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 12 46

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x06000 + 0x40p
     - PROF_PLL_K1(p)
     - RW
     - 0
     - Coefficient (format below).
   * - 0x06004 + 0x40p
     - PROF_PLL_K2(p)
     - RW
     - 0
     - Coefficient.
   * - 0x06008 + 0x40p
     - PROF_PLL_K3(p)
     - RW
     - 0
     - Coefficient.
   * - 0x0600C + 0x40p
     - PROF_FLL_K1(p)
     - RW
     - 0
     - Coefficient.
   * - 0x06010 + 0x40p
     - PROF_FLL_K2(p)
     - RW
     - 0
     - Coefficient.
   * - 0x06014 + 0x40p
     - PROF_DLL_K1(p)
     - RW
     - 0
     - Coefficient.
   * - 0x06018 + 0x40p
     - PROF_DLL_K2(p)
     - RW
     - 0
     - Coefficient.
   * - 0x0601C + 0x40p
     - PROF_SC_K1(p)
     - RW
     - 0
     - Coefficient.
   * - 0x06020 + 0x40p
     - PROF_SC_K2(p)
     - RW
     - 0
     - Coefficient.
   * - 0x06024 + 0x40p
     - PROF_PULLIN_AVG(p)
     - RW
     - 0x00001004
     - ``[2:0]`` LOG2, each pull-in code correction averages 2^LOG2 epochs.
       ``[8]`` FLL_LONG, the profile's FLL takes e_fl instead of e_f.
       ``[13:12]`` ROUNDS, the number of pull-in code corrections, 1 to 3
       (0 refused).
   * - 0x06400
     - LOOP_F_SC
     - RW
     - 0x5BA92A30
     - Carrier word of 14.322 MHz, 1,537,813,040.
   * - 0x06404
     - LOOP_F_TICK
     - RW
     - 0x0D182A99
     - Code word of the nominal tick rate 2.046 MHz, 219,687,577.

A coefficient register holds a signed mantissa M in ``[31:8]`` and a shift S in
``[5:0]``. It is applied to an error x as ``(M * x) >>> S``. The loop reads
profiles and the two constants at each update, so a write applies from the
next update that uses it.

A coefficient register takes any M and S. A single coefficient does not show
the loop order, and a DLL coefficient also carries the spacing factor g of the
channels that use the profile, so no register can tell whether its value
belongs to the bandwidth ranges of `Loop filters`_. Firmware keeps the
coefficients within those ranges, and the loops are specified only there.
Only the PULLIN profile's LOG2 and ROUNDS are used (`Pull-in code
correction`_), while FLL_LONG acts in every profile.

Channel sequencer registers
---------------------------

Channel c has a block at 0x07100 + 0x10 c.

.. list-table::
   :header-rows: 1
   :widths: 15 21 8 12 44

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x07000
     - SEQ_PLL_LOCK_THR
     - RW
     - 0x00004CCD
     - ``[15:0]`` signed threshold of the PLL lock metric, 1/32768 units
       (0.6 at reset).
   * - 0x07004
     - SEQ_CODE_LOCK_THR
     - RW
     - 0x00001A00
     - ``[15:0]`` C/N0 threshold in 1/256 dB-Hz (26 dB-Hz at reset).
   * - 0x07008
     - SEQ_SC_LOCK_THR
     - RW
     - 0x00004CCD
     - ``[15:0]`` signed threshold of the subcarrier lock metric
       ``Jbar / (Pbar - Nbar)``, 1/32768 units (0.6 at reset, for B1I as
       strong as B1C, see `C/N0 and lock metrics`_).
   * - 0x0700C
     - SEQ_DWELL_PULLIN
     - RW
     - 120
     - ``[15:0]`` epochs in PULL_IN, 1 to 65,535.
   * - 0x07010
     - SEQ_DWELL_PLL
     - RW
     - 50
     - ``[15:0]`` epochs of PLL lock needed, 1 to 65,535.
   * - 0x07014
     - SEQ_DWELL_SC
     - RW
     - 50
     - ``[15:0]`` epochs of subcarrier lock needed, 1 to 65,535.
   * - 0x07018
     - SEQ_AMBIG_EPOCHS
     - RW
     - 50
     - ``[15:0]`` epochs averaged in AMBIGUITY, 1 to 65,535.
   * - 0x0701C
     - SEQ_FALLBACK_DWELL
     - RW
     - 1000
     - ``[15:0]`` epochs in FALLBACK before a retry, 1 to 65,535.
   * - 0x07020
     - SEQ_RETRY_LIMIT
     - RW
     - 0x00000303
     - ``[3:0]`` SC, subcarrier retries, 0 to 15. ``[11:8]`` ACQ, search
       attempts per request, 1 to 15.
   * - 0x07024
     - SEQ_LOSS_COUNT
     - RW
     - 20
     - ``[15:0]`` epochs below a threshold that declare a loss, 1 to 65,535.
   * - 0x07028
     - SEQ_DWELL_FLL
     - RW
     - 0
     - ``[15:0]`` epochs of the frequency-pull phase at the start of PULL_IN,
       0 to 65,535. 0 gives no phase, and a value of SEQ_DWELL_PULLIN or
       more makes all of PULL_IN the phase.
   * - 0x07040
     - SEQ_EVENT_SUMMARY
     - RO
     - 0
     - ``[23:0]`` bit c is 1 when channel c has an enabled event bit set.
   * - 0x07100 + 0x10c
     - SEQ_CH_CMD(c)
     - WO
     - \-
     - ``[3:0]`` CMD: 1 ACQUIRE, 2 STOP, 3 MANUAL, 4 AUTO. Other values
       refused.
   * - 0x07104 + 0x10c
     - SEQ_CH_STATE(c)
     - RO
     - 0
     - Channel state (below).
   * - 0x07108 + 0x10c
     - SEQ_CH_EVENT(c)
     - W1C
     - 0
     - Channel events (below).
   * - 0x0710C + 0x10c
     - SEQ_CH_EVENT_EN(c)
     - RW
     - 0
     - ``[7:0]`` enables of the event bits.

A dwell other than SEQ_DWELL_FLL, a count or an ACQ limit of 0 is refused.
The sequencer reads the three lock thresholds as it handles each integration,
so a write applies from the next integration handled after it, which may be
one whose dump came before the write.

.. list-table:: SEQ_CH_STATE fields
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - ``[3:0]``
     - STATE
     - 0 IDLE, 1 HANDOFF, 2 PULL_IN, 3 PLL_LOCK, 4 SC_ENABLE, 5 AMBIGUITY,
       6 COHERENT, 7 FALLBACK, 8 REACQ.
   * - ``[4]``
     - PLL_LOCKED
     - PLL lock metric at or above its threshold.
   * - ``[5]``
     - CODE_LOCKED
     - C/N0 at or above its threshold.
   * - ``[6]``
     - SC_LOCKED
     - Subcarrier lock metric at or above its threshold.
   * - ``[7]``
     - NH_VALID
     - B1I NH phase in force.
   * - ``[8]``
     - SEC_VALID
     - Pilot secondary-code phase in force.
   * - ``[9]``
     - PILOT_CONFIRMED
     - Pilot polarity confirmed, four-quadrant PLL.
   * - ``[10]``
     - REQ_PENDING
     - An acquisition request waits for a queue entry.
   * - ``[11]``
     - MANUAL
     - Loops and state changes are suspended.
   * - ``[15:12]``
     - SC_RETRIES
     - Subcarrier retries made since the start.
   * - ``[19:16]``
     - ACQ_TRIES
     - Failed search attempts of the present request. Cleared by a new
       request and by a start, and kept in IDLE after ACQ_FAIL.

.. list-table:: SEQ_CH_EVENT bits
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Event
     - Set when
   * - 0
     - STATE
     - The channel changes state.
   * - 1
     - CODE_LOSS
     - Code lock is lost.
   * - 2
     - CARRIER_LOSS
     - Carrier lock is lost.
   * - 3
     - SC_LOSS
     - Subcarrier lock is lost in COHERENT.
   * - 4
     - BIT_SYNC
     - The NH phase is found.
   * - 5
     - PILOT
     - The pilot polarity is confirmed (with or without a half-cycle step).
   * - 6
     - ACQ_FAIL
     - The search attempts of a request are used up.
   * - 7
     - START_LATE
     - A start failed because its start sample had passed.

An event bit that is set and cleared in the same cycle stays set.

Measurement registers
---------------------

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 10 56

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x08000
     - MEAS_CFG
     - RW
     - 0
     - ``[0]`` EN, measurement records are formed at each epoch.
   * - 0x08004
     - MEAS_STATUS
     - RO
     - 0
     - ``[0]`` BUSY, a latched epoch is being copied or written out.
   * - 0x08008
     - MEAS_EPOCHS
     - RO
     - 0
     - Measurement epochs latched, wraps at 2^32.

Acquisition registers
---------------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x09000
     - ACQ_CENTER
     - RW
     - 0
     - Signed carrier word of the mixer center.
   * - 0x09004
     - ACQ_CODE
     - RW
     - 0
     - ``[5:0]`` code-table entry. ``[8]`` BOC, the code is a B1C code
       searched with the BOC(1,1) sign.
   * - 0x09008
     - ACQ_DOPP_START
     - RW
     - 0
     - Signed carrier word of the first Doppler bin, relative to the center.
   * - 0x0900C
     - ACQ_DOPP_STEP
     - RW
     - 0
     - ``[15:0]`` unsigned carrier word of the bin spacing.
   * - 0x09010
     - ACQ_GRID
     - RW
     - 0x00000001
     - ``[7:0]`` BINS, 1 to 255. ``[9:8]`` COH, coherent block of COH + 1 ms.
       A write with BINS = 0 is refused.
   * - 0x09014
     - ACQ_RATIO
     - RW
     - 0x00000180
     - ``[15:0]`` peak to second-peak ratio in 1/256 units (1.5 at reset).
   * - 0x09018
     - ACQ_TAG
     - RW
     - 0
     - ``[7:0]`` tag copied into the result.
   * - 0x0901C
     - ACQ_PUSH
     - WO
     - \-
     - ``[0]`` write 1 to push a request built from the registers above.
   * - 0x09020
     - ACQ_STATUS
     - RO
     - 0
     - ``[2:0]`` QUEUED, requests waiting in the queue. A running search is not
       counted. ``[3]`` BUSY, a search runs.
       ``[6:4]`` RESULTS, unread host results. ``[10:8]`` HOST, host
       requests queued, running or unread.
   * - 0x09040
     - ACQ_RES_STATUS
     - RO
     - 0
     - Head result: ``[0]`` VALID, ``[1]`` DETECTED, ``[15:8]`` TAG,
       ``[23:16]`` BIN of the peak.
   * - 0x09044
     - ACQ_RES_PEAK
     - RO
     - 0
     - Head result: largest non-coherent sum.
   * - 0x09048
     - ACQ_RES_SECOND
     - RO
     - 0
     - Head result: second peak.
   * - 0x0904C
     - ACQ_RES_CODE_PHASE
     - RO
     - 0
     - Head result: ``[15:0]`` code phase of the peak in half-ticks.
   * - 0x09050
     - ACQ_RES_DOPPLER
     - RO
     - 0
     - Head result: signed carrier word of the peak bin, relative to the
       center.
   * - 0x09054
     - ACQ_RES_INDEX_LO
     - RO
     - 0
     - Head result: sample index of the snapshot's first sample, bits 31:0.
   * - 0x09058
     - ACQ_RES_INDEX_HI
     - RO
     - 0
     - ``[15:0]`` index bits 47:32.
   * - 0x0905C
     - ACQ_RES_POP
     - WO
     - \-
     - ``[0]`` write 1 to remove the head result. Refused when the FIFO is
       empty.

A write of ACQ_PUSH or ACQ_RES_POP with bit 0 clear has no effect. The result
registers read 0 while the result FIFO is empty. The refusals of a push are in
`Request queue and results`_.

DMA registers
-------------

Ring r (0 for measurements, 1 for symbols and dump records) has a block at
0x0A000 + 0x40 r.

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 12 48

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x0A000 + 0x40r
     - DMA_BASE_LO(r)
     - RW
     - 0
     - Ring base address bits 31:0. Bits 2:0 must be 0.
   * - 0x0A004 + 0x40r
     - DMA_BASE_HI(r)
     - RW
     - 0
     - ``[7:0]`` ring base address bits 39:32.
   * - 0x0A008 + 0x40r
     - DMA_SIZE(r)
     - RW
     - 0x00000010
     - ``[23:0]`` ring size in 64-bit words, at least 16.
   * - 0x0A00C + 0x40r
     - DMA_WPTR(r)
     - RO
     - 0
     - ``[23:0]`` write pointer, the word offset where the next record goes.
   * - 0x0A010 + 0x40r
     - DMA_RPTR(r)
     - RW
     - 0
     - ``[23:0]`` read pointer, written by the host, less than SIZE.
   * - 0x0A014 + 0x40r
     - DMA_RING_CTRL(r)
     - RW
     - 0
     - ``[0]`` EN.
   * - 0x0A018 + 0x40r
     - DMA_RING_STATUS(r)
     - W1C
     - 0
     - ``[0]`` ERR, the ring stopped on a write error. ``[1]`` FULL, a record
       was dropped. ``[2]`` BUSY (RO), bursts of the ring are in flight.
   * - 0x0A01C + 0x40r
     - DMA_RING_THRESH(r)
     - RW
     - 0
     - ``[23:0]`` fill threshold in words, 0 disables.
   * - 0x0A100
     - DMA_AXI_CFG
     - RW
     - 0x00000F03
     - ``[3:0]`` AWCACHE. ``[6:4]`` AWPROT. ``[11:8]`` MAX_LEN, the longest
       burst in beats minus one.
   * - 0x0A104
     - DMA_FIFO_PEAK
     - CLR
     - 0
     - ``[10:0]`` the highest record FIFO level since reset or the last
       write, in 64-bit words (0 to 1,024).

Writes to DMA_BASE_LO, DMA_BASE_HI and DMA_SIZE are refused while the ring is
enabled, and so are a base with bits 2:0 set and a size below 16. A DMA_RPTR
value not less than SIZE is refused.

NCO registers
-------------

Channel c has a block at 0x10000 + 0x100 c. The staging registers hold the
context of the next host start, the shadow registers hold host updates until a
commit, and the live registers show the running context. Offsets 0x30 to 0x3C,
0x58, 0x60 to 0x7C and 0xA8 to 0xFC of a block are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 8 56

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x00
     - NCO_STG_B1C_PHASE
     - RW
     - 0
     - B1C carrier phase at the start sample. The cycle count starts at 0.
   * - 0x04
     - NCO_STG_B1C_FREQ
     - RW
     - 0
     - B1C carrier word.
   * - 0x08
     - NCO_STG_B1I_PHASE
     - RW
     - 0
     - B1I carrier phase at the start sample. The cycle count starts at 0.
   * - 0x0C
     - NCO_STG_B1I_FREQ
     - RW
     - 0
     - B1I carrier word.
   * - 0x10
     - NCO_STG_CODE_FRAC
     - RW
     - 0
     - Tick fraction at the start sample.
   * - 0x14
     - NCO_STG_CODE_TICK
     - RW
     - 0
     - ``[14:0]`` tick count at the start sample.
   * - 0x18
     - NCO_STG_CODE_FREQ
     - RW
     - 0
     - Code word.
   * - 0x1C
     - NCO_STG_EPOCH
     - RW
     - 0
     - ``[14:0]`` epoch count at the start sample.
   * - 0x20
     - NCO_STG_START_LO
     - RW
     - 0
     - Start sample index bits 31:0.
   * - 0x24
     - NCO_STG_START_HI
     - RW
     - 0
     - ``[15:0]`` start sample index bits 47:32.
   * - 0x28
     - NCO_START
     - WO
     - \-
     - ``[0]`` GO, ``[1]`` STOP.
   * - 0x2C
     - NCO_STATUS
     - RO
     - 0
     - ``[1:0]`` RUN, 0 stopped, 1 starting, 2 running. ``[2]`` START_LATE.
       ``[3]`` SLEWING. ``[8:4]`` PENDING, one bit per shadow field
       (B1C_FREQ in bit 4, then B1I_FREQ, CODE_FREQ, SLEW and STEP in
       bit 8). ``[23:16]`` GEN.
   * - 0x40
     - NCO_SHD_B1C_FREQ
     - RW
     - 0
     - Host B1C carrier word.
   * - 0x44
     - NCO_SHD_B1I_FREQ
     - RW
     - 0
     - Host B1I carrier word.
   * - 0x48
     - NCO_SHD_CODE_FREQ
     - RW
     - 0
     - Host code word.
   * - 0x4C
     - NCO_SHD_SLEW_RATE
     - RW
     - 0
     - Signed code-rate offset. Refused if its magnitude exceeds
       LOOP_F_TICK >> 1.
   * - 0x50
     - NCO_SHD_SLEW_COUNT
     - RW
     - 0
     - ``[15:0]`` samples the offset is held for.
   * - 0x54
     - NCO_SHD_STEP
     - RW
     - 0
     - ``[0]`` B1C_HALF, ``[1]`` B1I_HALF, half-cycle carrier steps.
   * - 0x5C
     - NCO_COMMIT
     - WO
     - \-
     - ``[4:0]`` FIELDS, one bit per shadow field in the order of PENDING
       (B1C_FREQ in bit 0, STEP in bit 4).
       ``[15:8]`` GEN, the generation the update is meant for.
   * - 0x80
     - NCO_B1C_PHASE
     - RO
     - \-
     - Live B1C phase. A read takes a snapshot of the whole live context.
   * - 0x84
     - NCO_B1C_CYCLES
     - RO
     - \-
     - B1C cycle count of the snapshot.
   * - 0x88
     - NCO_B1C_FREQ
     - RO
     - \-
     - B1C carrier word of the snapshot.
   * - 0x8C
     - NCO_B1I_PHASE
     - RO
     - \-
     - B1I phase of the snapshot.
   * - 0x90
     - NCO_B1I_CYCLES
     - RO
     - \-
     - B1I cycle count of the snapshot.
   * - 0x94
     - NCO_B1I_FREQ
     - RO
     - \-
     - B1I carrier word of the snapshot.
   * - 0x98
     - NCO_CODE_FRAC
     - RO
     - \-
     - Tick fraction of the snapshot.
   * - 0x9C
     - NCO_CODE_TICK
     - RO
     - \-
     - ``[14:0]`` tick count of the snapshot.
   * - 0xA0
     - NCO_CODE_FREQ
     - RO
     - \-
     - Code word of the snapshot, without any slew offset.
   * - 0xA4
     - NCO_EPOCH
     - RO
     - \-
     - ``[14:0]`` epoch count of the snapshot.

The snapshot holds the context after the update of one sample of the channel.
Which sample is not defined, but all ten values belong to the same one. Each
channel keeps its own snapshot until its next NCO_B1C_PHASE read. The start and
commit rules, with their refusals, are in `Channel start and stop`_
and `NCO updates`_.

Memories
========

Code SRAM
---------

The code SRAM holds 65,536 words of 32 bits (2 Mbit). A code-table entry e
places a code at word ``CODE_ENTRY_BASE(e)``, and chip a of that code is bit
``a mod 32`` of word ``(base + (a >> 5)) mod 65536``. Codes therefore start on
a word boundary. A B1I code has 2,046 chips and takes 64 words, and a B1C data
or pilot code has 10,230 chips and takes 320 words. The 63 satellites need
44,352 words, so the SRAM has room to spare.

.. list-table:: Where each channel finds its codes
   :header-rows: 1
   :widths: 30 20 50

   * - Code
     - Entry
     - Required length
   * - B1I ranging code
     - ``CH_CODES.B1I``
     - 2,046 in modes 1, 2 and 5
   * - B1C pilot primary code
     - ``CH_CODES.PILOT``
     - 10,230 in modes 2 to 5
   * - B1C data code
     - ``CH_CODES.DATA``
     - 10,230 in mode 4
   * - Pilot secondary code
     - ``CH_CODES.SEC`` (secondary table)
     - 1,800, or the channel cannot use a secondary phase

The channel reads the code table at its start. A later change of an entry
applies at the next start that uses it, and a search reads its entry when it
begins.

Secondary-code SRAM
-------------------

The secondary-code SRAM holds 4,096 words. Secondary entry e places a pilot
secondary code of 1,800 chips at word ``SEC_ENTRY_BASE(e)``, packed like the
ranging codes, in 57 words. 63 codes take 3,591 words. The 20-chip B1I NH code
is common to all satellites and sits in ``DUMP_NH_CODE`` instead.

Host access and prefetch
------------------------

Each channel has a 32-chip prefetch buffer per code (B1I, pilot, data) that is
refilled from the code SRAM ahead of the prompt. The SRAM has one port shared
by prefetch refills, acquisition reads and host accesses, with fixed priority
in that order, until a host access has waited 8 cycles. It then goes ahead of
acquisition reads, and no new refill read is started until it has been
granted, which takes at most 3 more cycles. A refill delayed so is still far
ahead of its chips, and a host access keeps within the 64-cycle limit of
`AXI4-Lite rules`_ even while all 24 channels restart at once. Host reads and writes of code words are executed in the order
of the AXI4-Lite accesses, and a read returns the last value written.

A host write to a code that a channel is using is allowed. Chips already in
that channel's buffer keep their old value, and any refill read that follows
the write sees the new value. The new chips therefore appear in the correlators
somewhere between the write and 32 chips later, and the exact chip is not
defined. Secondary chips are read in the epoch before they are used, so a write
to a secondary code in use applies within one primary code period, at a point
that is not defined either. Tests that need exact results must not write a code
while it is in use.

If a needed chip is not in a buffer when its slot runs (a chip underrun), the
replica repeats the last chip it took from its buffer (+1 if it has taken none
since the start), counter CHIP_UNDERRUN increments and the integration is
flagged. Underruns cannot happen in normal operation,
because the code phase only moves forward and a start fills the buffers before
its start sample.

Channel processing
==================

Three correlator engines each serve eight slots, and channel c runs in engine
``c >> 3``, slot ``c mod 8``. Each round of ten core cycles takes one sample,
and a running channel processes all samples from its start sample on. All
24 channels see the same sample in the same round, which is why they can be
latched together at a measurement epoch. The schedule itself is not visible at
the ports. What is visible is that each sample enters each running channel's
integration once, with none lost or repeated.

NCO state
---------

.. list-table:: Context of one channel
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Width
     - Meaning
   * - Phi_C
     - 64
     - B1C carrier, cycle count in bits 63:32 and phase in bits 31:0.
   * - W_C
     - 32
     - B1C carrier word, signed.
   * - Phi_I, W_I
     - 64, 32
     - B1I carrier, same formats.
   * - t
     - 15
     - Tick count, modulo the code length in ticks L.
   * - f
     - 32
     - Tick fraction.
   * - W_K
     - 32
     - Code word, unsigned.
   * - R, K_s
     - 32, 16
     - Slew rate (signed) and remaining slew samples.
   * - E
     - 15
     - Epoch count, modulo 18,000.
   * - D
     - 16
     - Carrier dither LFSR.
   * - Z
     - 15
     - Noise PRBS.

L is 2,046 in mode 1 and 20,460 in modes 2 to 5, where the B1C primary code
spans ten epochs. In modes 2 to 5 the start rules keep ``E mod 10`` equal to
``floor(t / 2046)``, so E also counts B1C primary periods.

Sample n of a channel uses the state as it stands before sample n (for the
start sample, the staged context) and then updates it:

::

   W_eff = (W_K + (K_s > 0 ? R : 0)) mod 2^32
   sum   = f + W_eff
   f     = sum mod 2^32
   carry = (sum >= 2^32)
   t     = (t + carry) mod L
   K_s   = (K_s > 0) ? K_s - 1 : 0
   Phi_C = (Phi_C + sext(W_C)) mod 2^64
   Phi_I = (Phi_I + sext(W_I)) mod 2^64
   D     = (D >> 1) xor (D[0] ? 0xB400 : 0)
   Z     = carry ? (Z >> 1) xor (Z[0] ? 0x6000 : 0) : Z

Sample n ends a half-epoch when ``carry`` is 1 and the new t is a multiple of
1,023. It ends an epoch when ``carry`` is 1 and the new t is a multiple of
2,046, and then ``E = (E + 1) mod 18000``. The effective code word must stay
at or above half the nominal tick rate, since slower codes could overflow the
accumulators, which wrap and do not saturate.

At a dump (`Integration`_) the pending shadow fields apply after the update
above, as described in `NCO updates`_. A half-cycle step adds 2^31 to Phi_C or
Phi_I, carrying into the cycle count.

Replicas
--------

Each sample has three code positions. With ``delta_I = S_I * 2^27`` and
``delta_C = S_C * 2^28``, where S_I and S_C are the ``CH_SPACING`` fields, the
early and late positions are

::

   E:  f_E = (f + delta) mod 2^32,   t_E = (t + carry_E) mod L
   P:  f_P = f,                      t_P = t
   L:  f_L = (f - delta) mod 2^32,   t_L = (t - borrow_L) mod L

using delta_I for the B1I replicas and delta_C for the pilot replicas. The E-L
spacing is therefore S_I/16 of a B1I chip and S_C/16 of a B1C chip. The
replica values, each +1 or -1, are

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Replica
     - Value
   * - B1I at X = E, P, L
     - ``c_I[t_X mod 2046]``
   * - Pilot at X = P, E, L
     - ``c_P[floor(t_X / 2)] * b11(t_X)``
   * - BOC(6,1) at P
     - ``c_P[floor(t_P / 2)] * b61(f_P)``
   * - Data at P
     - ``c_D[floor(t_P / 2)] * b11(t_P)``
   * - Noise
     - ``c_I[t_P mod 2046] * z``

where ``b11(t)`` is +1 for even t, ``b61(f)`` is +1 when ``floor(6 f / 2^32)``
is even, and z is +1 when ``Z[0]`` is 0. c_I, c_P and c_D are the B1I, pilot
and data codes of the channel's entries. All subcarriers are sine-phased and
start positive, as in the reference paper, Section 2.1.

A correlator is active when its code entry has the length its code needs and,
for the B1C codes, when L is 20,460. An inactive correlator accumulates zero.
The noise correlator is always active and takes +1 for the B1I chip when the
channel has no active B1I code. The noise replica is uncorrelated with all
satellites, so its output gives the noise floor for the C/N0 estimate.

Carrier wipe-off
----------------

Both carrier NCOs read the same 32-entry table. The entry index is the top five
bits of the phase plus a dither shared by the two NCOs of the channel and a
phase correction C, which is looked up by phase bits 29:24:

::

   k_C = ((Phi_C[31:0] + D * 2^12 + C[Phi_C[29:24]] * 2^19) mod 2^32) >> 27
   k_I = ((Phi_I[31:0] + D * 2^12 + C[Phi_I[29:24]] * 2^19) mod 2^32) >> 27
   y   = x * (COS[k] - j SIN[k])  =  (x_I COS[k] + x_Q SIN[k]) + j (x_Q COS[k] - x_I SIN[k])

with the entries below. Each quarter of the table is the one before it turned
by a quarter cycle (``COS[k + 8] = -SIN[k]`` and ``SIN[k + 8] = COS[k]``), and
the first quarter is symmetric about 45 degrees (``COS[7 - k] = SIN[k]``).

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - k
     - COS[k]
     - SIN[k]
   * - 0-7
     - 3, 2, 3, 3, 3, 1, 1, 0
     - 0, 1, 1, 3, 3, 3, 2, 3
   * - 8-15
     - 0, -1, -1, -3, -3, -3, -2, -3
     - 3, 2, 3, 3, 3, 1, 1, 0
   * - 16-23
     - -3, -2, -3, -3, -3, -1, -1, 0
     - 0, -1, -1, -3, -3, -3, -2, -3
   * - 24-31
     - 0, 1, 1, 3, 3, 3, 2, 3
     - -3, -2, -3, -3, -3, -1, -1, 0

The correction is a signed value for each 1/256 cycle of a quarter, and it
repeats every quarter cycle as the table does:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Phi[29:24]
     - C
   * - 0-15
     - -1, 0, 1, 3, 6, 8, 12, 13, 8, 1, -5, -9, -11, -11, -8, -2
   * - 16-31
     - -1, -5, -7, -9, -10, -9, -6, -3, 2, 6, 9, 10, 9, 8, 5, 1
   * - 32-47
     - 2, 8, 11, 11, 9, 5, 0, -8, -13, -12, -8, -6, -3, -1, 0, 1
   * - 48-63
     - -1, -5, -7, -9, -10, -9, -6, -3, 2, 6, 9, 10, 9, 8, 5, 1

The dither spans two table steps (2^28). A carrier parked near 0 Hz apparent
Doppler therefore reads two neighbouring entries in turn, and the PLL settles
where their mean lies on the signal. The entries are chosen for those pair
means rather than one by one: the sum of entries k and k + 1 lies within 0.7
degree of the angle 2 pi (k + 1) / 32. For example, entries 0 and 1 sum to
5 + 1j, at 11.3 degrees against 11.25, which is why entries 1 and 2 are out of
angular order. A dither of one step cannot get there with 3-bit entries,
because the 7-level grid has no point between 0 and 18.4 degrees.

Between two pair means the dithered mean moves along the chord from one to the
other, and since the pair means differ in length it runs ahead of the phase on
some chords and behind it on others, by up to 0.002 cycle (0.004 T_s in the
subcarrier delay). At 50 dB-Hz that is more than the jitter of the delay.
The correction shifts the dithered read by up to 13/256 of a step in each
1/256 cycle, so that the mean wipe-off lands on the carrier phase. With it the
mean follows the phase to within 0.0007 cycle at any phase, and to 0.00014
cycle RMS over the cycle. The values come from the carrier search of make
carrier-study, which takes for each 1/256 cycle the value with the smallest
worst angle error in it.

Against an exact wipe-off the table costs 0.39 dB of correlation for a carrier
that sweeps it: 0.06 dB from the dither span, 0.31 dB from the spread of entry
magnitudes (``COS[k]^2 + SIN[k]^2`` from 5 to 18) and 0.03 dB from the
correction. The reported C/N0 is lower by the same amount, and ``CN0_SCALE``
can take it back. Entries 3 and 4 give the largest product, 768, for which the
accumulators are sized (`Correlators and partial sums`_). The dither also
rotates every wipe-off by one table step (1/32 cycle) on average. That rotation
is common to both carriers, so it cancels in the subcarrier delay and only
offsets the absolute carrier phases. D
is loaded at the channel's start with ``0xACE1 xor (c << 8)``, the start sample
uses that value, and D steps after each sample as shown above. The B1C wipe-off
uses k_C and feeds the pilot, BOC(6,1) and data correlators. The B1I wipe-off
uses k_I and feeds the B1I and noise correlators. The B1C NCO phase includes
the quarter cycle of the pilot's quadrature convention (the +pi/2 of y_B1C in
the reference paper, Section 3), so in lock the wiped pilot BOC(1,1) part sits
on the real axis and the data and BOC(6,1) parts on the negative imaginary axis.

Z is loaded at the start with ``0x7FFF xor c`` and steps at each tick of the
prompt, so the start sample uses the loaded value.

Correlators and partial sums
----------------------------

.. list-table:: The nine correlators, in record order
   :header-rows: 1
   :widths: 8 22 16 54

   * - No.
     - Correlator
     - Carrier
     - Replica
   * - 0
     - B1I E
     - B1I
     - B1I at E
   * - 1
     - B1I P
     - B1I
     - B1I at P
   * - 2
     - B1I L
     - B1I
     - B1I at L
   * - 3
     - Pilot P
     - B1C
     - Pilot at P
   * - 4
     - Pilot E
     - B1C
     - Pilot at E
   * - 5
     - Pilot L
     - B1C
     - Pilot at L
   * - 6
     - BOC(6,1) P
     - B1C
     - BOC(6,1) at P
   * - 7
     - Data P
     - B1C
     - Data at P
   * - 8
     - Noise
     - B1I
     - Noise

Each correlator adds ``y * r`` (complex sample times the replica value) into a
26-bit signed accumulator per component, which wraps modulo 2^26. The largest
product is 768, and a half-epoch at half the nominal code rate is about 40,000
samples, so a full-scale half-epoch stays below 2^25. At the end of each
half-epoch the nine sums are handed on with the channel, its generation, the
epoch count E of their samples (before the update of the last sample), a half
bit (0 for the first half of an epoch) and a last bit that marks the end of an
integration. The next sample starts new sums. The first sample of a channel
after a start loads the accumulators instead of adding, so nothing of an
earlier run survives.

Integration
-----------

The NCO alone decides where an integration ends, and marks the partial sum
that closes it with the last bit. The integrate-and-dump unit closes the
integration on that bit and does not count half-epochs itself. An integration
ends at an epoch boundary. The sample that ends it is the channel's dump
sample, and the end is its dump.

The integration length in force, N_cur, changes only at a dump. Where N_cur is
applied to one integration (C/N0, the loop's N and N_k, dwell and loss counts,
the pilot check and the ambiguity window) it means the epochs that integration
holds, the N of its dump record. At each dump the channel sets
``N_cur = N_eff``, the largest member of the allowed set A that does not
exceed ``CH_MODE.EPOCHS``, evaluated after the phases and flags of that dump
apply. A is the intersection of:

* In modes 1, 2 and 5 (B1I data), {1} until the NH phase is valid and the
  divisors of 20 (1, 2, 4, 5, 10, 20) afterwards.
* In modes 2 to 5 (B1C pilot), the divisors of 10 (1, 2, 5, 10) until the
  pilot polarity is confirmed and 1 to 20 afterwards.
* While the sequencer is in HANDOFF or PULL_IN, {1}.

For example, a joint-mode channel with N = 20 integrates 1 epoch before bit
sync, 10 epochs after bit sync and 20 epochs once the pilot is confirmed. A
B1C pilot channel with N = 7 integrates 5 epochs and then 7.

With K the number of epochs completed in the present integration, an epoch
boundary ends the integration when any of these hold:

* It is the first epoch boundary after the channel's start.
* K equals N_cur.
* The channel has a grid and the new epoch count E' satisfies
  ``(E' + O) mod N_cur == 0``.

The grid is the B1I bit grid in modes 1, 2 and 5 once the NH phase is valid,
with O the NH offset. In modes 3 and 4 it is the B1C primary grid with O = 0,
and only when N_cur divides 10. Other cases have no grid. In modes 2 and 5 the
B1I bit edges coincide with B1C primary edges, because both signals are aligned
to system time, so the bit grid also keeps a 10-epoch integration inside one
primary period. Since 18,000 is a multiple of 20, the grid runs unbroken
through the frame wrap, and an integration with no grid simply runs on. For
example, with N = 7 and no grid, integrations run back to back through the wrap
even though 18,000 = 7 x 2,571 + 3.

A write of EPOCHS in mid-integration changes nothing until the next dump.

Secondary-code wipe-off
-----------------------

Integration sums are formed from the partial sums after secondary wipe-off.
With E the epoch tag of a partial sum:

* In modes 1, 2 and 5, when the NH phase is valid, the B1I E, P and L sums are
  multiplied by the NH chip ``NH[(E + O_NH) mod 20]``.
* In modes 2 to 5, when the secondary phase is valid, the pilot P, E, L and
  BOC(6,1) sums are multiplied by the secondary chip
  ``SEC[(floor(E / 10) + O_SEC) mod 1800]``.

O_NH and O_SEC are the OFFSET fields of ``DUMP_NH_PHASE`` and
``DUMP_SEC_PHASE``. A write to either register, whether by the host or by the
sequencer, applies at the channel's next dump, so the integration in progress
is wiped with the old phase throughout. A start puts the register values in
force at the start sample. The data and noise sums are not wiped.

Each integration sum is the 32-bit signed sum (wrapping) of the wiped partial
sums of one correlator over the integration. A partial sum of another
generation is dropped and counted (STALE_DROP). If a partial sum is lost at a
full partial-sum FIFO, the integration is flagged, and if the lost one carried
the last bit, the integration runs on into the next one. Each engine's FIFO
holds 8 partial sums, and a sum is lost when the FIFO holds 8 in the cycle it
arrives, even if one leaves in that cycle. The flag is carried by the channel's
next partial sum that enters the FIFO, so the integration that contains that
sum is the one flagged LOST. An integration that runs on is reported once. Its
sums hold the partial sums that arrived, its words, slew and steps are those of
the partial sum that finally closes it, and N counts the epochs whose
first-half partial sum arrived.

FLL half-sums
-------------

The FLL uses three correlators of the code of its prompt (`Discriminator
sources`_): B1I E, P and L when the FLL prompt is the B1I prompt, and pilot E,
P_C and pilot L when it is P_C. The BOC(6,1) sum enters through P_C only. For
each epoch inside an integration, each of the three gives a first-half sum h1
and a second-half sum h2 from the two partial sums of that epoch, before
secondary wipe-off. The integration keeps

::

   cross = sum over its epochs and the three correlators of  Im(h2) Re(h1) - Re(h2) Im(h1)
   dot   = sum over its epochs and the three correlators of  Re(h2) Re(h1) + Im(h2) Im(h1)

Adding early and late to the prompt triples the signal power seen by the
discriminator while the code error is still large, and early and late keep
their signal when the prompt sits near a zero of the correlation. An epoch cut
by the channel's start, or one whose half was lost at a full partial-sum FIFO,
counts with its missing half taken as zero for all three correlators. In modes
2 and 5 the FLL prompt of an epoch is chosen by the sequencer state when the
epoch's first half is processed, and the second half uses the same choice. The
pilot prompt combination is formed for each partial sum, and the products are
exact, with the sums wrapping at 64 bits.

Symbols
-------

Symbols are summed from the prompt partial sums separately from the tracking
integration, and a symbol record is written for each one while
``CH_MODE.SYM_EN`` is 1.

* B1I symbols, in modes 1, 2 and 5 once the NH phase is valid: the complex sum
  of the NH-wiped B1I P over the 20 epochs with ``(E + O_NH) mod 20`` from 0 to
  19.
* B1C data symbols, in mode 4: the complex sum of the data P over the 10 epochs
  with ``E mod 10`` from 0 to 9.

Only complete symbols are written, so the first symbol after a start or after
bit sync is the first one that begins afterwards. The partial sum that holds
the start sample never opens a symbol, even when the start falls on a symbol
edge, because the start cuts into its first tick. A lost partial sum, or a
change of the NH offset at a dump, abandons the symbol in progress.
``CH_MODE.SYM_EN`` and ``CH_TAG`` are read when a symbol completes. When the
symbol output is stalled, partial sums wait in the engines' FIFOs, so a long
stall ends as PSUM_OVERFLOW rather than as a lost symbol. A full dump queue
does not hold the partial sums back: an integration that closes while the queue
holds 32 is dropped and counted as DUMPQ_OVERFLOW. Symbols are complex, so data
can be recovered differentially even while the subcarrier loop is open.

Channel start and stop
======================

A channel is stopped, starting or running (``NCO_STATUS.RUN``). The host
starts it by writing ``NCO_START`` with GO set, from the context in its NCO
staging registers. The start sample S0 is the 48-bit index in
``NCO_STG_START_HI`` and ``NCO_STG_START_LO``, and the staged phases, tick,
fraction, epoch and words are the state in force for sample S0.

The sequencer starts a channel at a handoff (`Handoff`_) with a context of its
own, which is checked and run exactly like a GO, with the same refusals. It
does not write the staging registers, so a start that the host is staging
meanwhile stays intact. A GO and a handoff start that arrive together are
taken one after the other, the GO first.

A GO write takes a copy of the staging registers, so later writes to them only
affect a later start. A GO is refused (SLVERR) when:

* Both GO and STOP are set, or neither is.
* ``CTRL.TRACK_EN`` is 0 or ``CH_MODE.MODE`` is 0.
* The channel is already starting.
* The staged tick count is not below L, or the staged epoch is not below
  18,000.
* In modes 2 to 5, ``E mod 10`` differs from ``floor(t / 2046)``.
* An entry that the mode needs (`Code SRAM`_) has a different length.

A GO on a running channel restarts it, which is how a channel is moved to
another satellite while the other slots carry traffic. The start runs in this
order:

1. The slot stops at once. It accumulates nothing more and sends no more
   partial sums. The generation (``NCO_STATUS.GEN``, 8 bits) increments, pending
   shadow fields are cleared and RUN reads 1 (starting).
2. The start waits until no partial sum, integration or loop update of the
   channel is still in flight in the integrate-and-dump unit or the loop,
   including dump records that the DMA has not yet taken.
3. The channel's integration, symbol, FLL, discriminator and loop state is
   initialized, the code memory fills the three prefetch buffers for the
   staged tick, and the staged context is written into the stopped channel's
   context in one write. Write-backs of the old run that are still in flight
   carry the old generation and are discarded.
4. The slot stays stopped until sample S0. S0 is the channel's first sample
   and loads its accumulators, and RUN reads 2 (running).

Anything of the old generation that is met after step 1 (partial sums,
integrations, symbol sums, loop updates and shadow writes) is dropped and
counted as STALE_DROP, so nothing of the old run can reach the new one. A
loop request of the old generation counts once, whether or not it would have
been committed. A start is guaranteed to make S0 when S0 is at least 4,096
samples after the sample index at the GO write. If S0 has already passed when
step 3 ends, the channel stays stopped, ``NCO_STATUS.START_LATE`` and the
channel's START_LATE event are set, and nothing else happens. START_LATE
clears at the next GO. Sample indices wrap at 2^48, so S0 has passed when
(S0 - N) mod 2^48 is at least 2^47, where N is the index of the next sample
the slots take.

At a start the sequencer enters HANDOFF and then PULL_IN at S0, unless the
channel is in manual operation (`Commands`_). The loop state starts from the
staged words, with the integrators of the filters at zero.

STOP, written to ``NCO_START`` or given as the STOP command of the sequencer,
stops the slot at once. If the channel was starting or running, the generation
increments and pending shadows are cleared. In any state it withdraws the
channel's acquisition request, pending, queued or running, and returns the
sequencer to IDLE. A STOP during a start abandons it. A STOP on a stopped
channel with nothing pending has no effect. Clearing ``CTRL.TRACK_EN`` acts
as a STOP on every channel.

NCO updates
===========

All NCO updates, from the host or from the loop, go through shadow registers
and apply only at the channel's dump. The shadow has five fields, each with a
pending flag:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Applied at the dump
   * - B1C_FREQ
     - W_C takes the new word.
   * - B1I_FREQ
     - W_I takes the new word.
   * - CODE_FREQ
     - W_K takes the new word.
   * - SLEW
     - R takes the new rate and K_s the new count, replacing any slew still
       running.
   * - STEP
     - Phi_C and Phi_I gain 2^31 where the step bits ask for it.

The host writes the shadow registers (``NCO_SHD_*``) and then writes
``NCO_COMMIT`` with the fields to commit and the generation it means. The
commit copies the selected fields into the pending shadow and sets their
pending flags, so an update that spans several registers cannot be applied
in part. The loop writes its fields and commits them the same way on an
internal port. A commit is refused (SLVERR) when FIELDS is 0 or the channel is
not running. A commit whose GEN differs from the channel's generation is
dropped and counted as STALE_DROP, with an OKAY response, which protects a new
run from an update meant for the old one.

The dump reads the pending fields and clears their flags in the same cycle.
The dump sample itself still runs on the old values (its update uses the old
words), the step is added at the end of that update, and the new words and the
slew drive the samples from the next one on. A commit that arrives in the
dump's cycle or later applies at the following dump, because a set of a pending
flag wins over the clear. For the host this gives a simple rule: a commit
whose write response comes at least two rounds (20 core cycles) before the
round of the dump sample applies at that dump, one written after that round
applies at the next dump, and in between either may happen.

The loop computes its update from integration k while integration k+1 runs, so
the update applies at the dump that ends k+1 and drives integration k+2. The
loop filters are designed for this one-integration transport delay. A loop
update carries the epoch tag of the integration it was computed from, which
names the dump it is meant for (the one that ends the following integration).
An update committed after that dump applies at the next dump and increments
LATE_UPDATE. With 24 channels the loop needs about 15 us
per round of updates, far less than the shortest integration, so the counter
must stay at zero.

The integrations of one channel are processed one at a time, in their order.
When the dump queue holds two or more integrations of a channel (after its
output has stalled, for example), the next one waits at the head of the queue
until the loop has taken the update request of the previous one. The
integrations of other channels behind it wait as well, for about 110 core
cycles plus the loop's time for the requests ahead (about 50 cycles each). In
normal operation a channel's integrations are at least an epoch apart and
nothing waits.

Code phase is not stepped. A correction is a slew, a signed code-rate offset
R of at most ``LOOP_F_TICK >> 1`` held for K_s samples from a dump, so the code
phase stays continuous and only moves forward, no extra epoch can appear and the
prefetch buffers keep up. For example, R = 2^26 held for 64 samples moves the
code by one tick. The half-cycle carrier step is the only phase step,
and it too applies only at a dump. ``NCO_STATUS.SLEWING`` is 1 while K_s is not
zero.

The words read back in ``NCO_*_FREQ`` and carried in records are the base
words, without a slew offset.

Modes and loops
===============

Modes
-----

The mode is set per channel (``CH_MODE.MODE``) and taken at the start. Joint
and B1C modes are acquired on the B1C pilot, because a B1I search cannot give
the 10 ms B1C code phase. Legacy B1I is acquired on B1I.

.. list-table::
   :header-rows: 1
   :widths: 16 17 22 23 22

   * - Mode
     - B1C carrier word
     - B1I carrier word
     - Code word
     - Tracking states
   * - 1 legacy B1I
     - unused
     - Costas PLL on B1I P
     - F_TICK + q763(W_I + F_SC) + DLL on B1I E-L
     - PULL_IN, PLL_LOCK
   * - 2 BPSK-like B1I
     - PLL on pilot P
     - W_C - q110(W_C) - F_SC
     - F_TICK + q770(W_C) + DLL on B1I E-L
     - PULL_IN, PLL_LOCK
   * - 3 B1C pilot
     - PLL on pilot P
     - unused
     - F_TICK + q770(W_C) + DLL on pilot E-L
     - PULL_IN, PLL_LOCK
   * - 4 B1C data plus pilot
     - PLL on pilot P
     - unused
     - F_TICK + q770(W_C) + DLL on pilot E-L
     - PULL_IN, PLL_LOCK
   * - 5 joint coherent
     - PLL on pilot P
     - W_C - q110(W_C) - F_SC + subcarrier filter
     - F_TICK + q770(W_C) + DLL on B1I E-L
     - PULL_IN, PLL_LOCK, SC_ENABLE, AMBIGUITY, COHERENT, FALLBACK

F_SC and F_TICK are ``LOOP_F_SC`` and ``LOOP_F_TICK``. The frequency plan has
integer ratios, f_B1/f_sc = 110, f_B1/(2 f0) = 770 and f_B1I/(2 f0) = 763, and
the loops use them as constant multiplies instead of divides:

::

   q110(W) = (W * 39045157 + 2^31) >>> 32      39045157 = round(2^32 / 110)
   q770(W) = (W * 5577880  + 2^31) >>> 32      5577880  = round(2^32 / 770)
   q763(W) = (W * 5629053  + 2^31) >>> 32      5629053  = round(2^32 / 763)

W is a signed 32-bit word and the constant an unsigned 32-bit fraction, so the
product is exact and the result is rounded to the nearest word, ties up. All
words are then formed modulo 2^32. W_C and W_I in the table are the words
committed by the same update (``word`` in `Loop filters`_). The argument
W_I + F_SC of q763 is formed modulo 2^32 and taken as signed. For a Doppler f_D on B1C, the B1I carrier sits
at ``f_D * 109/110 - f_sc`` because the subcarrier carries code Doppler, and
the code rate is ``2 f0 + f_D/770``. Mode 4 differs from mode 3 only in giving
B1C data symbols.

Discriminator sources
---------------------

The combined pilot prompt adds 3/8 of the BOC(6,1) prompt, rotated onto the
BOC(1,1) axis, to the pilot prompt:

::

   Re(P_C) = Re(P_pilot) - ((3 * Im(P_boc6)) >>> 3)
   Im(P_C) = Im(P_pilot) + ((3 * Re(P_boc6)) >>> 3)

.. list-table::
   :header-rows: 1
   :widths: 14 22 20 16 14 14

   * - Mode
     - State
     - PLL and FLL prompt
     - PLL type
     - DLL
     - Subcarrier
   * - 1
     - all
     - B1I P
     - two-quadrant
     - B1I
     - none
   * - 2, 5
     - HANDOFF, PULL_IN
     - B1I P
     - two-quadrant
     - B1I
     - open
   * - 2, 5
     - all other states
     - P_C
     - see below
     - B1I
     - see below
   * - 3, 4
     - all
     - P_C
     - see below
     - pilot
     - none

The pilot PLL is two-quadrant until the pilot polarity is confirmed and
four-quadrant afterwards. In mode 5 the subcarrier branch uses the
non-coherent discriminator in SC_ENABLE and AMBIGUITY and the coherent one in
COHERENT, and it is open in the other states. In mode 2 it is always open. In
pull-in the B1I prompt is used because its BPSK(2) correlation, with zeros at
plus and minus one tick, is 1.5 times wider than the BOC(1,1) main peak and has
no side peaks.

Discriminators
--------------

Each integration gives the discriminators below, computed from its sums. An
angle is a signed 32-bit fraction of a cycle (2^32 per cycle) and a ratio is a
signed 32-bit fraction with 2^31 standing for 1, saturated at 2^31 - 1. The
implementation may differ from the exact formulas by at most 2^-16 cycle for
angles and 2^-15 for ratios.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Discriminator
     - Formula
     - Range
   * - PLL, four-quadrant
     - ``e_p = atan2(Im P, Re P) / (2 pi)``
     - [-1/2, 1/2) cycle
   * - PLL, two-quadrant
     - ``e_p = atan(Im P / Re P) / (2 pi)``
     - [-1/4, 1/4] cycle
   * - FLL
     - ``e_f = atan2(cross, dot) / (2 pi)``, per half-epoch of 0.5 ms
     - [-1/2, 1/2) cycle, plus or minus 1 kHz
   * - FLL, one-epoch
     - ``e_fl = atan(Im S / Re S) / (4 pi)``, per half-epoch
     - [-1/8, 1/8] cycle, plus or minus 250 Hz
   * - DLL
     - ``D = (|E| - |L|) / (|E| + |L|)``
     - [-1, 1]
   * - Subcarrier, coherent
     - ``e_s = atan(Im P_I / Re P_I) / (2 pi)``
     - [-1/4, 1/4] cycle
   * - Subcarrier, non-coherent
     - ``e_s = w(atan2(P_I) - atan2(P_C))``, ``w(x) = x - round(2x)/2``
     - [-1/4, 1/4) cycle

P is the prompt of the PLL, P_I the B1I prompt and E, L the early and late sums
of the DLL's code. A two-quadrant angle with Re = 0 is plus or minus 1/4 by the
sign of Im, and any angle of a zero vector is 0, as is D when both magnitudes
are 0. The non-coherent discriminator is eq. (11) of the reference paper
(Section 3) taken as a difference of angles instead of a complex product, and
the coherent one is eq. (10), both in our axis convention. Positive errors mean
that the signal is ahead of the replica, and each loop raises its word for a
positive error.

The one-epoch FLL discriminator e_fl compares an integration k with the
channel's previous one, k-1, over the three correlators of the FLL
(`FLL half-sums`_):

::

   S = sum over X in {E, P, L} of  X_k conj(X_k-1)

X are the integration sums of the FLL prompt's code, with P the PLL prompt
(P_I or P_C, formed from the integration sums as above) and E, L the early and
late sums of that code (B1I E, L with P_I, and pilot E, L with P_C). The angle
of S is the carrier phase advance over one epoch, so it is halved to give the
advance per half-epoch, in the units of e_f, and one set of FLL coefficients
serves both. The angle is two-quadrant, which makes it blind to a sign change
of the sums between the two integrations, such as a secondary or NH chip or a
data bit. The division by 2 rounds toward minus infinity on the 32-bit angle.

e_fl is 0 unless all of these hold:

* Integration k does not have the first flag.
* The channel's previous integration, k-1, is of the same generation, and the
  epoch tag of k is that of k-1 plus one, modulo 18,000.
* Both integrations are one epoch long (N = 1).
* Both used the same PLL prompt, P_I or P_C.

The previous integration is the channel's latest one handled by the
discriminator unit, whatever its generation, and an integration
with the first flag only loads it. With N = 1 in the handoff and pull-in states
(`Integration`_), the discriminator is thus defined from the second
integration after a start until integrations grow longer. Because the sums of
an integration of one epoch are below 2^27 in magnitude, S is exact in 58 bits.

C/N0 and lock metrics
---------------------

With P_ref the prompt of the PLL and N the noise sum, each integration gives
``p = Re(P_ref)^2 + Im(P_ref)^2`` and ``n = Re(N)^2 + Im(N)^2``. When P_ref is
P_C, n is scaled to ``(73 * n) >> 6`` because P_C also carries 9/64 of the
BOC(6,1) noise. The channel smooths, with SH = ``DISC_LOCK_FILTER.SHIFT``,

::

   Pbar = Pbar + ((p - Pbar) >>> SH)
   Nbar = Nbar + ((n - Nbar) >>> SH)
   Ibar = Ibar + ((Re(P_ref)^2 - Im(P_ref)^2 - Ibar) >>> SH)
   Jbar = Jbar + ((Re(P_I)^2 - Im(P_I)^2 - Jbar) >>> SH)

in exact integer arithmetic, as wide as it needs, and the first integration
after a start loads them directly. Then

::

   C/N0 = 10 log10((Pbar - Nbar) / Nbar) + 30 - 10 log10(N_cur) + CN0_SCALE / 256   [dB-Hz]

reported in unsigned 1/256 dB-Hz, 0 when Pbar is not above Nbar and saturated
at 0xFFFF (as when Nbar is 0 and Pbar is above it). The reported value may
differ from the formula by at most 0.05 dB. The PLL lock metric is
``Ibar / Pbar`` and the subcarrier lock metric ``Jbar / (Pbar - Nbar)``, both
in signed 1/32768 units, rounded to the nearest unit (ties up) and saturated to
-32768 and 32767. The PLL metric is 0 when Pbar is 0, and the subcarrier
metric is 0 when Pbar is not above Nbar.
PLL_LOCKED, SC_LOCKED and CODE_LOCKED compare the two metrics and C/N0 with
their thresholds (at or above is locked).

The subcarrier metric is the in-phase B1I prompt power as a fraction of the
signal power of the PLL prompt, which is P_C in mode 5 from PLL_LOCK on. Its
denominator does not follow the B1I power, so a loss of B1I power alone drives
the metric towards 0. A ratio of two B1I terms would keep its value until the
noise filled its denominator. A channel in subcarrier lock, with a B1I prompt
phase error phi, reads about

::

   sc_metric = (P_B1I / P_B1C) * cos(2 phi) / (sqrt(29/44) + 3/8 * sqrt(1/11))^2
             = 1.169 * (P_B1I / P_B1C) * cos(2 phi)

where P_B1I / P_B1C is the power of the B1I signal against the whole B1C
signal and the divisor is the signal share of P_C (`Discriminator sources`_).
With B1I as strong as B1C the metric is about 1.17 before saturation, so the
reset threshold of 0.6 asks for a phase error within about 30 degrees. For
another power split the threshold is scaled by P_B1I / P_B1C. Once the B1I
power is lost the metric falls by a factor of (1 - 2^-SH) per integration, and
with SH = 2 it drops from 1.17 below 0.6 in 3 integrations. SC_LOSS then
follows SEQ_LOSS_COUNT epochs later (`States`_). The noise of the
metric grows as C/N0 falls, so weak signals need longer integrations or a
larger SH.

Loop filters
------------

The loop runs once per integration of a channel, as soon as its discriminators
are ready, using the profile of the sequencer state in which the integration
ran: FREQ for an integration of the frequency-pull phase at the start of
PULL_IN, PULLIN for the rest of PULL_IN, COHERENT in COHERENT and LOCK in the
other states. The profile numbers come from ``CH_PROFILE`` at the channel's
start. Coefficients are set for an
integration of 1 ms and the loop scales them by the length N = N_cur of the
integration, so one profile serves any N. ``C(K, x) = (M * x) >>> S`` is a
coefficient applied to an error, sign-extended to 64 bits. Filter states are
signed 64-bit values in units of 2^-32 word, reset at the start.

Carrier loop, an FLL-aided third-order PLL on the controlled word (W_C in modes
2 to 5, W_I in mode 1), with state v (word) and a (word per integration):

::

   ehat = (e_p + (v_w - F_k) * 20000 N_k + (v_w - F_k1) * 40000 N_k1) mod 2^32   (signed)
   a    = a + N^2 * (C(PLL_K3, ehat) + C(FLL_K2, e_r))
   v    = v + N * (C(PLL_K2, ehat) + C(FLL_K1, e_r)) + a
   word = (v + C(PLL_K1, ehat) + 2^31) >>> 32

Here ``v_w = (v + 2^31) >>> 32`` is v before this update, F_k and N_k are the
word and length of integration k that gave the errors, and F_k1 and N_k1 those
of integration k+1, which already runs. ehat is the phase error predicted for
the start of integration k+2, where the new word takes over, so the filter
carries the phase over the integration that runs on the old word. The FLL
error e_r is e_f, or e_fl when ``PROF_PULLIN_AVG.FLL_LONG`` of the profile in
use is 1 (`Discriminators`_). At the start, v holds the staged word and a is
zero.

Code loop, a carrier-aided second-order DLL with state u:

::

   u    = u + N * C(DLL_K2, D)
   dll  = (u + C(DLL_K1, D) + 2^31) >>> 32

Subcarrier branch of mode 5, a second-order loop with state z, closed only in
SC_ENABLE, AMBIGUITY and COHERENT:

::

   z    = z + N * C(SC_K2, e_s)
   sc   = (z + C(SC_K1, e_s) + 2^31) >>> 32

When the branch is open, sc is 0 and z is cleared. The words of the mode table
are then formed from word, dll and sc, and committed together (CODE_FREQ,
with B1C_FREQ in modes 2 to 5 and B1I_FREQ in modes 1, 2 and 5). When the
sequencer clears an update's commit (manual operation, an update of an old
generation, the update that makes the channel leave tracking, or an
integration that ran in IDLE, HANDOFF or REACQ), the loop
commits nothing, and its filter states, the pull-in sum and the pull-in count
stay as they were.

Firmware computes the coefficients from the loop bandwidths B (Hz) with
T0 = 1 ms, using the standard designs:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Loop
     - Coefficients
     - Unit factor U
   * - PLL, third order
     - w = B/0.7845. K1 = 2.4 w, K2 = 1.1 w^2 T0, K3 = w^3 T0^2
     - 107.3741824
   * - PLL, second order (pull-in)
     - w = B/0.53. K1 = 1.414 w, K2 = w^2 T0, K3 = 0
     - 107.3741824
   * - FLL, second order
     - w = B/0.53. K1 = 2000 x 1.414 w T0, K2 = 2000 x w^2 T0^2
     - 107.3741824
   * - DLL, second order
     - w = B/0.53. K1 = 1.414 w g, K2 = w^2 T0 g
     - 214.7483648
   * - Subcarrier, second order
     - w = B/0.53. K1 = 1.414 w, K2 = w^2 T0
     - 107.3741824

A first-order FLL uses K1 of the second-order design and K2 = 0.

The register holds ``M = round(K U 2^S)`` with S chosen as large as keeps M
within 24 signed bits. U converts Hz (or ticks per second) per unit of error
into register units, and the 2000 turns an angle per half-epoch into Hz. g is
the code error in ticks per unit of D in the linear region, ``(32 - S_I)/32``
for B1I E-L and ``(32 - 3 S_C)/48`` for pilot E-L. The specified ranges are
1 to 40 Hz for the PLL, 1 to 20 Hz for the FLL and 0.05 to 5 Hz for the DLL.
A profile for pull-in closes a wide second-order PLL (PLL_K3 = 0) next to a
first-order FLL (FLL_K2 = 0), with PLL_K1 above FLL_K1, so that the carrier is
phase-locked when PULL_IN ends. PLL_LOCKED must then hold from within
SEQ_LOSS_COUNT epochs of entering PLL_LOCK, while the smoothed lock metric
still carries the pull-in history. A profile for lock typically has FLL
coefficients of zero. For example, the loop testbench uses a pull-in profile of
a 40 Hz PLL, a 15 Hz FLL and a 5 Hz DLL, and a lock profile of a 30 Hz
third-order PLL and a 2 Hz DLL.

A frequency-pull phase (``SEQ_DWELL_FLL`` above 0) lets the FREQ profile run
an FLL alone first. A FREQ profile has PLL coefficients of zero and a
first-order FLL on e_f, which covers plus or minus 1 kHz. The PULLIN and LOCK
profiles can then take e_fl, which covers only plus or minus 250 Hz but is
formed over whole epochs and is less noisy than e_f. The setting we recommend
for a handoff error of 500 Hz and half a tick is a frequency-pull phase of 50
epochs (``SEQ_DWELL_FLL``) with a 20 Hz FLL on e_f and a 5 Hz DLL, then 90
epochs of a 40 Hz second-order PLL beside a 20 Hz first-order FLL on e_fl and
a 5 Hz DLL with G = 4 and two rounds (``SEQ_DWELL_PULLIN`` 140), and a lock
profile of a 30 Hz third-order PLL, a 2 Hz first-order FLL on e_fl and a 2 Hz
DLL.

Pull-in code correction
-----------------------

A second-order DLL at 5 Hz alone would need about 430 ms to bring half a tick
below T_s/2, so PULL_IN makes R_n code corrections in rounds of 2^G
integrations, where G is ``PROF_PULLIN_AVG.LOG2`` and R_n
``PROF_PULLIN_AVG.ROUNDS`` of the channel's PULLIN profile, also during the
frequency-pull phase (the FREQ profile's fields do not count here). The loop
counts the integrations of PULL_IN whose updates it commits (all of one epoch)
from the start of PULL_IN. Round r takes the integrations (r-1) 2^G + 1 to
r 2^G, sums D over them, and with the update of its last one computes

::

   Davg  = sum(D) >>> G
   delta = (Davg * Gc) >>> 14          (2^-32 tick units, signed)
   R     = delta >= 0 ? 2^26 : -2^26
   K_s   = min((|delta| + 2^25) >> 26, 65535)

with ``Gc = (32 - S_I) * 1024`` for B1I E-L and Gc from the table below for
pilot E-L. If K_s is not 0, the loop commits R and K_s as a slew with that
update, so the code moves by delta rounded to 1/64 tick. The sum then restarts
at zero for the next round, and after round R_n D is no longer summed. For
example, with G = 4 and R_n = 2 the corrections go with the updates of the
16th and 32nd committed integrations of PULL_IN, and the second one measures
the code error left by the first. G and R_n are read at each update, so a
round ends with the integration that brings its count to 2^G or more, and a
write during PULL_IN acts on the round in progress. Corrections that PULL_IN
does not reach before it ends (SEQ_DWELL_PULLIN below R_n 2^G) are not made.

.. list-table:: Gc for pilot E-L, round((32 - 3 S_C) x 2^15 / 48)
   :header-rows: 1

   * - S_C
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - Gc
     - 19797
     - 17749
     - 15701
     - 13653
     - 11605
     - 9557
     - 7509
     - 5461

Channel sequencer
=================

States
------

Each channel has a tracking state machine that acts at the channel's dumps.
Dwell times and loss counts are in epochs, so at each dump the sequencer adds
the N_cur of the integration that ended. "Held for X epochs" means the
condition was true at each dump for integrations that add up to at least X
epochs, restarting from zero whenever it is false.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - State
     - Behaviour
     - Leaves when
   * - IDLE
     - Channel stopped, nothing pending.
     - A start (HANDOFF) or an ACQUIRE command (REACQ).
   * - HANDOFF
     - The start sequence runs.
     - The start sample is reached (PULL_IN), or the start fails (IDLE).
   * - PULL_IN
     - FLL and wide DLL, with the FREQ profile for the first SEQ_DWELL_FLL
       epochs (the frequency-pull phase) and the PULLIN profile after, one
       epoch per integration, PROF_PULLIN_AVG.ROUNDS averaged code
       corrections.
     - After SEQ_DWELL_PULLIN epochs: PLL_LOCK if CODE_LOCKED, else REACQ
       with CODE_LOSS.
   * - PLL_LOCK
     - PLL with the LOCK profile. PLL lock is declared once PLL_LOCKED has
       held for SEQ_DWELL_PLL epochs in this state.
     - Mode 5: SC_ENABLE when PLL lock is declared. Other modes stay here.
       REACQ with CARRIER_LOSS if lock is not declared within
       SEQ_DWELL_PLL + SEQ_LOSS_COUNT epochs. A declaration made at the dump
       that reaches that count is within it.
   * - SC_ENABLE
     - Subcarrier branch closed, non-coherent discriminator.
     - AMBIGUITY once SC_LOCKED has held for SEQ_DWELL_SC epochs. FALLBACK if
       that does not happen within SEQ_DWELL_SC + SEQ_LOSS_COUNT epochs. A hold
       completed at the dump that reaches that count is within it.
   * - AMBIGUITY
     - Checks the code and subcarrier delays against each other (below).
     - COHERENT when a window passes.
   * - COHERENT
     - Coherent subcarrier discriminator with the COHERENT profile. The
       combined delay is valid.
     - FALLBACK with SC_LOSS.
   * - FALLBACK
     - BPSK-like tracking, subcarrier branch open.
     - SC_ENABLE after SEQ_FALLBACK_DWELL epochs, if fewer than
       RETRY_LIMIT.SC retries were made since the start. Otherwise the
       channel stays here.
   * - REACQ
     - Channel stopped, an acquisition request pending or running, or a
       detection waiting for its handoff.
     - HANDOFF on a confirmed detection, IDLE with ACQ_FAIL after
       RETRY_LIMIT.ACQ failed searches or when the handoff start is
       refused.

From PLL_LOCK on, these checks also run in each state:

* CODE_LOCKED false for SEQ_LOSS_COUNT epochs: REACQ with CODE_LOSS.
* Once PLL lock has been declared, PLL_LOCKED false for SEQ_LOSS_COUNT epochs:
  REACQ with CARRIER_LOSS.
* In AMBIGUITY and COHERENT, SC_LOCKED false for SEQ_LOSS_COUNT epochs:
  FALLBACK (with SC_LOSS in COHERENT).

A loss takes precedence over a fallback, and a fallback over a step forward
made by the same integration. The loss counts run on when the channel moves
between these states, while SEQ_DWELL_PLL and SEQ_DWELL_SC are held within
one visit of their state. The dwell of every state restarts when the state is
entered. A pilot check that completes with a positive sum on the integration
that takes the channel to REACQ still sets the PILOT event, but REACQ clears
the confirmation (PILOT_CONFIRMED reads 0), and a negative sum on that
integration makes no half-cycle step.

Going to REACQ stops the slot, increments the generation and clears pending
shadows, as a STOP does, but the channel keeps its request and the Doppler it
had (W_C in modes 2 to 5, W_I + F_SC in mode 1) for the search. The
integration that takes the channel to REACQ sends no loop request, because
its update would not be committed, so a loss of lock drops nothing of the old
generation and STALE_DROP does not count.

Epoch budget
------------

The target is coherent lock within 400 epochs from a handoff error of plus or
minus 500 Hz and half a tick at 40 dB-Hz. With the reset values and N = 1 the
worst case of each state on the way is:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - State
     - Bound
     - Epochs
   * - HANDOFF
     - Start sample within one epoch
     - 1
   * - PULL_IN
     - SEQ_DWELL_PULLIN
     - 120
   * - PLL_LOCK
     - SEQ_DWELL_PLL + SEQ_LOSS_COUNT
     - 70
   * - SC_ENABLE
     - SEQ_DWELL_SC + SEQ_LOSS_COUNT
     - 70
   * - AMBIGUITY
     - Two windows of SEQ_AMBIG_EPOCHS
     - 100
   * - Total
     -
     - 361

With the recommended frequency-pull setting of `Loop filters`_
(SEQ_DWELL_PULLIN 140) PULL_IN takes 140 epochs and the total is 381. A failed
AMBIGUITY window starts another, so the budget holds only when the code error
left by pull-in is below T_s/4.

Bit sync
--------

In modes 1, 2 and 5, once the PLL is locked (PLL_LOCKED) and while the NH phase
is not valid, the sequencer looks for the NH phase. Integrations are then one
epoch long. For each pair of consecutive epochs E-1 and E of one generation it
forms the transition bit ``x = (Re(P_E * conj(P_{E-1})) < 0)`` from the B1I
prompts, which does not depend on the carrier phase. For each candidate offset
o from 0 to 19, and unless ``(E + o) mod 20 == 0`` (a possible data edge), it
adds 1 to the score of o when x equals ``NH[(E + o) mod 20] xor NH[(E - 1 + o)
mod 20]``. After a window of 100 pairs, the best offset o* (the lowest on a tie)
is taken if its score is at least 90 and all other scores are at most its score
minus 10. The sequencer then writes o* with VALID to ``DUMP_NH_PHASE`` and sets
the BIT_SYNC event. Otherwise all scores restart. The B1C data symbol edge
needs no search, because it is the B1C primary code edge.

The epoch E of an integration is one less than its epoch tag. A pair is two
one-epoch integrations of one generation with consecutive tags. A pair is
counted when the later integration has PLL_LOCKED set, the channel is in a
tracking state in automatic operation, and the NH phase is neither in force nor
written (``DUMP_NH_PHASE.VALID`` is 0). Pairs that are not counted leave the
scores unchanged. The scores restart at a start and while the NH phase is
valid.

Pilot polarity
--------------

The pilot secondary-code phase comes from the host through ``DUMP_SEC_PHASE``
(a handoff from an acquisition result clears both phase registers, a host
start does not). While the two-quadrant PLL is locked,
the carrier may sit half a cycle off, which the four-quadrant discriminator
would read as plus or minus pi. So, once the secondary phase is in force and
PLL_LOCKED is 1, the sequencer sums ``Re(P_C)`` (wiped) over the next
integrations that cover 10 epochs. If the sum is negative it commits a B1C
half-cycle step, which applies at the next dump. The subcarrier delay is taken
modulo T_s, so the step leaves it unchanged. At the dump where the step applies,
or at once for a positive sum, the polarity is confirmed, the PILOT event is
set, the PLL is four-quadrant from the next integration and integrations may
exceed 10 epochs. A write that makes the secondary phase invalid clears the
confirmation at the dump where it applies.

The check runs in PLL_LOCK and later states in automatic operation. An
integration without PLL_LOCKED, without the secondary phase in force, or with
``DUMP_SEC_PHASE.VALID`` at 0 starts the sum again, and a sum of zero counts as
positive. The sequencer clears the confirmation when it handles an integration
whose secondary phase is not in force or whose ``DUMP_SEC_PHASE`` reads
invalid, so a write made shortly after a dump may clear it one integration
early.

Ambiguity resolution
--------------------

In AMBIGUITY the sequencer takes, at each dump, the code delay c and subcarrier
delay s of the context after the dump sample (`Combined delay`_) and forms
``r = (c - s) - round(c - s)`` in T_s. Over a window of integrations that cover
at least SEQ_AMBIG_EPOCHS epochs it sums ``r * N_cur`` and the epochs. The
window passes when the absolute weighted sum is at most a quarter of the epoch
sum, that is, when the mean distance of the code delay from the chosen
subcarrier chip is at most T_s/4. A failed window starts a new one, and so does
every integration that does not act in AMBIGUITY (in manual operation, for
example), so the first window opens with the first integration after the
channel enters the state.

With SEQ_AMBIG_EPOCHS = 4, integrations of 3 and 1 epochs with r = 0.25 T_s
and r = 0.5 T_s give a weighted sum of 1.25 T_s against a limit of 1 T_s, so
the window fails, although the mean of the two residuals is below the limit.

Commands
--------

``SEQ_CH_CMD`` takes one command per write.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - CMD
     - Name
     - Effect
   * - 1
     - ACQUIRE
     - Stops the channel if it runs, clears the try count and enters REACQ
       with a request built from the channel and the acquisition registers
       (`Sequencer requests`_). It replaces a request the channel already
       has. Refused when MODE is 0, when DOPP_STEP exceeds the limit of the
       coherent block, or when the entry the search needs (the pilot entry
       in modes 2 to 5, the B1I entry in mode 1) has the wrong length.
   * - 2
     - STOP
     - As ``NCO_START`` STOP. The state becomes IDLE.
   * - 3
     - MANUAL
     - Suspends the loop commits, state changes and requests of the channel.
       Discriminators, lock metrics and records carry on. The channel keeps
       its words until the host commits new ones. A queued or running search
       of the channel is withdrawn, and its request waits, pending, until
       AUTO. A detection that waits for its handoff is kept and handed off
       after AUTO. A handoff whose start is already being computed completes.
   * - 4
     - AUTO
     - Ends manual operation. The sequencer resumes in its present state with
       its dwell and loss counts restarted.

Manual operation survives starts and stops, so a host can set MANUAL and then
start a channel that runs only on host-committed words. A start in manual
operation takes the mode but leaves the state unchanged. A stop puts a channel
in HANDOFF or a tracking state to IDLE, also in manual operation, and host
commands act in manual operation. Bit sync and the pilot check pause in manual
operation, but a half-cycle step already requested is still confirmed.

Events and interrupts
---------------------

Each event of `Channel sequencer registers`_ sets its bit in ``SEQ_CH_EVENT``.
When it is also enabled in ``SEQ_CH_EVENT_EN``, the channel's bit in
``SEQ_EVENT_SUMMARY`` reads 1 and IRQ status bit CHAN_EVENT is set, so any
state change can raise the interrupt. The summary bit clears when the host
clears the event bits, and CHAN_EVENT is cleared separately in IRQ_STATUS.
CHAN_EVENT is set for each occurrence of an enabled event, whether or not its
bit was already set, and enabling a bit that is already set does not set it.

The lock flags, NH_VALID, SEC_VALID and C/N0 of ``SEQ_CH_STATE`` and of the
measurement records are those of the latest integration of the present
generation, and they read 0 after a start, a stop or REACQ.

Measurements
============

Epoch latch
-----------

The measurement epoch sample is the sample that carries the epoch flag. For
each channel that is running at that sample, the context after the sample's
update is latched, in the form it is written back for the next sample. That
includes an epoch increment, a half-cycle step and new words applied by a dump
on the same sample. Channels that are stopped or starting are not latched, and
a channel whose start sample is the epoch sample is. All channels are latched
on the same sample, because each of the three engines latches a slot into its
bank in that slot's cycle of the round.

For each latched epoch, ``MEAS_EPOCHS`` increments and IRQ status bit
MEAS_EPOCH is set. If ``MEAS_CFG.EN`` is 1 when the epoch is latched, one
measurement record per latched channel is formed, in ascending channel order,
and otherwise none. ``MEAS_STATUS.BUSY`` is 1 from the latch until the last
record has entered the record FIFO or been dropped. Without records, BUSY is 1
only while the latch banks are written and copied, for about 45 core cycles,
so an epoch flag three samples or fewer after a latched epoch always overruns. An epoch
flag that arrives while BUSY is 1 is ignored and counted as MEAS_OVERRUN, and it
does not increment MEAS_EPOCHS. Epochs at least 1,000 samples apart do not overrun, because a
record that finds the record FIFO full is dropped rather than waited for.

Combined delay
--------------

The code delay c and the subcarrier delay s are in units of T_s, both fixed
point with 32 fraction bits:

::

   c  = 14 * ((2046 * E + (t mod 2046)) * 2^32 + f)            (61 bits)
   s  = (2 * (Phi_C[31:0] - Phi_I[31:0]) - 2^31) mod 2^32
   d  = c - s                                                 (signed)
   w  = (d + 2^31) >>> 32                                      (round, ties up)
   cd = (w * 2^32 + s) mod (515592000 * 2^32)

This is ``s = frac(2 (theta_C - theta_I) - 1/2)`` and ``cd = s + round(c - s)``,
eq. (12) of the reference paper (Section 3) counted in T_s. The 1/2 removes the
quarter cycle of the pilot's quadrature convention. The frame of 18,000 epochs
of 28,644 T_s is 515,592,000 T_s, not a power of two, so the result is reduced
modulo that number, and cd - c, taken modulo the frame, always lies in
(-T_s/2, T_s/2]. For
example, c = 0.2 T_s and s = 0.9 T_s give round(-0.7) = -1 and cd = -0.1 T_s,
which is reported as 515,591,999.9 T_s. When c - s is an integer plus one
half, the upper integer is chosen. The combined delay is formed for
all channels and marked valid only in COHERENT.

Measurement record
------------------

The record layout is in `Record formats`_. The state, mode, lock flags, C/N0,
tag and gap flag are the values in force when the record is formed, a few tens
of core cycles after the epoch sample. It carries the latched tick,
fraction, epoch, carrier phases and cycle counts and carrier words, the
combined delay, the sample index of the epoch sample, the latest C/N0 and lock
flags, the state, the mode, the tag and the gap flag (IRQ status bit 1 when the
record is formed).

Acquisition
===========

Capture
-------

A search begins when the engine is free, ``CTRL.ACQ_EN`` is 1 and a request
is at the head of the queue. It captures the next 163,840 delivered samples,
starting with sample S0, which is reported as the result's index. Sample n of
the capture (n = 0 to 163,839) is mixed to the request's center and five
samples are summed and requantized to a 4-bit complex value:

::

   psi_n = (n * CENTER) mod 2^32,   k = psi_n >> 27
   y_n   = x_n * (ACOS[k] - j ASIN[k])
   Y_g   = y_5g + y_5g+1 + y_5g+2 + y_5g+3 + y_5g+4
   q_g   = clamp((Y_g + 32) >>> 6, -8, 7)               (per component)

The acquisition table holds ``ACOS[k] = round(3 cos(2 pi (k + 1/2) / 32))``
and ``ASIN[k] = round(3 sin(2 pi (k + 1/2) / 32))``, that is 3, 3, 3, 2, 2, 1,
1, 0 for ACOS[0] to ACOS[7] and ASIN[k] = ACOS[k - 8], the rest following by
the quarter-cycle turns. The tracking table of `Carrier wipe-off`_ is chosen
for its dither, and the acquisition mixers have none, so they keep the
rounded table. The Doppler wipe-off of the search below uses it too.
The snapshot holds q_0 to q_32767 (4.096 ms at 8 Msps), where g counts groups
of five samples and j is the imaginary unit. CENTER is the signal's
baseband carrier word with the tracking sign convention, 0 for B1C and
``-LOOP_F_SC`` for B1I. If a sample with the gap flag arrives during the
capture, the capture starts again from the next sample.

Search grid
-----------

A request has B bins (``ACQ_GRID.BINS``), bin b at the carrier word
``W_b = DOPP_START + b * DOPP_STEP`` relative to the center, and coherent blocks
of T = COH + 1 ms. Hypothesis h places the replica at h/2 ticks at the
snapshot's first sample, so hypotheses are half a tick apart (half a B1I chip,
a quarter of a B1C chip). A code of L_a ticks (2,046 without BOC, 20,460 with
BOC) has 2 L_a hypotheses, searched in passes of 512. B1I needs 8 passes and
B1C 80, and hypotheses of the last pass beyond 2 L_a - 1 are skipped.

The search runs bin by bin, and within a bin pass by pass. Each pass replays
the whole snapshot at one sample per cycle:

::

   rho_g  = (g * 5 * W_b) mod 2^32,  k = rho_g >> 27
   z_g    = q_g * (ACOS[k] - j ASIN[k])
   u_g    = floor(g * 5 * LOOP_F_TICK / 2^31)             (half-ticks elapsed)
   m      = (h + u_g) mod (2 L_a),  tick = m >> 1
   r_h(g) = c_I[tick]                         (no BOC)
          = c_P[tick >> 1] * b11(tick)       (BOC)
   A_h,i  = sum over block i of z_g * r_h(g)

The replica moves by at most one hypothesis per group, so u_g follows the
formula while ``5 * LOOP_F_TICK < 2^31`` (about twice the nominal tick rate),
and above that it advances by one per group. LOOP_F_TICK is read when a search
begins. Block i covers ``g = 8000 T i`` to ``8000 T (i + 1) - 1`` for i from 0 to
``floor(4 / T) - 1``, so a 3 ms block is used once. Then

::

   m_h,i = min((Re(A_h,i)^2 + Im(A_h,i)^2) >> 10, 2^32 - 1)
   V_h   = sum over i of m_h,i, saturating at 2^32 - 1

A pass replays the groups of its coherent blocks only (32,000 for T of 1, 2 or
4 ms, 24,000 for 3 ms), so one bin and one pass take about 32,000 cycles at
T = 1 ms, and a search of 201 bins takes about 0.13 s for B1I and about 1.3 s
for B1C.

The bin spacing must not exceed 1/(2T), or a signal midway between bins can be
lost. The limits in carrier words are:

.. list-table::
   :header-rows: 1

   * - T
     - 1 ms
     - 2 ms
     - 3 ms
     - 4 ms
   * - Limit
     - 500 Hz
     - 250 Hz
     - 166.7 Hz
     - 125 Hz
   * - Largest DOPP_STEP
     - 53,687
     - 26,843
     - 17,895
     - 13,421

Peak list
---------

The search keeps four entries, each a value with its hypothesis and bin. Each
final V_h is offered to the list in search order (bins in order, passes in
order, h ascending). With S the set of entries whose hypothesis lies within
plus or minus 3 of h (modulo 2 L_a, in any bin):

* If S is not empty and V_h is larger than all entries of S, the entries of S
  are removed and V_h is inserted. Otherwise V_h is discarded.
* If S is empty, V_h is inserted when fewer than four entries are held, or
  replaces the smallest entry when V_h is larger than it. Of several smallest
  entries of equal value, the one inserted first is replaced.

Entries are therefore separate peaks, at least 4 hypotheses (two ticks) apart,
and one correlation peak with its BOC(1,1) side peaks fills one entry. The peak
is the largest entry (the earliest on a tie) and the second peak the largest
of the others, or 0 when there is none. The signal is detected when the peak is
not 0 and ``peak * 256 >= second * RATIO``.

Request queue and results
-------------------------

Requests from the host (``ACQ_PUSH``) and from the sequencers share a queue of
four entries and run in order. A push captures the acquisition registers. It is
refused (SLVERR, and ACQ_REFUSED and REG_REFUSED increment) when the queue is
full, when the host already has four requests queued, running or unread, when
DOPP_STEP exceeds the limit of the coherent block, or when the entry's length
does not match the BOC bit (10,230 with BOC, 2,046 without). Because of the
host limit, host results do not wait for room in the result FIFO.

A host request's result enters the four-entry result FIFO when its search
ends, and IRQ status bit ACQ_DONE is set. The ``ACQ_RES_*`` registers show the
oldest result, with DETECTED, the peak and second values, the code phase h of
the peak, its Doppler word ``W_b`` relative to the center, its bin, the tag and
S0. ``ACQ_RES_POP`` removes it.

Sequencer requests
------------------

A channel in REACQ holds a pending request until a queue entry is free. Pending
channels enter the queue one per cycle in round-robin channel order, and a host
push in the same cycle takes the entry first. The request uses the channel's
pilot entry with BOC in modes 2 to 5 and its B1I entry without BOC in mode 1,
with center 0 or ``-LOOP_F_SC``, and DOPP_STEP, BINS, COH and RATIO from the
acquisition registers. DOPP_START is the register value for an ACQUIRE
command. After a loss of lock the bins are centered on the Doppler the channel
had, ``DOPP_START = D_last - floor((B - 1) / 2) * DOPP_STEP``. D_last is taken
from the carrier words in force after the dump of the integration that made
the loss.

A start of the channel (by the host or by another handoff), a STOP written to
``NCO_START``, the STOP and ACQUIRE commands, and MANUAL withdraw the channel's
request: a queued entry is
removed, and a running search ends without a result.

A detection is confirmed by a second search on a fresh snapshot, which runs
next, ahead of the queue, once ``CTRL.ACQ_EN`` is 1. It has 5 bins of step
``DOPP_STEP >> 1`` with ``DOPP_START = W_b - 2 * (DOPP_STEP >> 1)``, centered
on the detected bin, and one pass of the 512 hypotheses
``(h_c - 256 + k) mod 2 L_a``, offered in the order of k from 0 to 511. h_c
carries the detected phase h from the first snapshot's S0 to the fresh
snapshot's S0', because the code has moved on meanwhile (by thousands of
half-ticks over a B1I search):

::

   D   = ((S0' - S0) * LOOP_F_TICK) mod (2 L_a * 2^31)
   h_c = (h + floor((D + 2^30) / 2^31)) mod 2 L_a

A first search that does not detect ends the attempt at once, and its outcome
carries DETECTED 0 with that search's h, W_b and S0. If the confirmation also
detects, the sequencer hands off. Otherwise the attempt has failed,
ACQ_TRIES increments, and the request goes back to pending until
RETRY_LIMIT.ACQ attempts have been made. Sequencer results do not enter the
result FIFO.

Handoff
-------

From the confirmation result (h, W_b, S0) the sequencer forms a start context
and starts the channel with it (`Channel start and stop`_), waiting first while
``CTRL.TRACK_EN`` is 0, at ``S1 = I + 4096``, with I the index of the latest
sample taken by the slot scheduler when the handoff is computed. In modes 2 to 5 ``W_C = W_b``, W_I follows the
mode table (0 in modes 3 and 4), and in mode 1 ``W_I = W_b - F_SC``. W_K is
formed from them as in the mode table with a zero DLL term. Then

::

   P = (h * 2^31 + (S1 - S0 - 2) * W_K) mod (L * 2^32)
   t = P >> 32,   f = P mod 2^32
   E = floor(t / 2046) in modes 2 to 5, 0 in mode 1

and both carrier phases are 0. W_K is unsigned here, and sample indices are
added and subtracted modulo 2^48. The 2 moves the result from the middle of a
five-sample group to its first sample. The handoff clears both phase
registers (OFFSET and VALID) once the start context is computed, before the
start is offered (NH first, then the secondary phase). They stay cleared if
the start is then refused, and a STOP, ACQUIRE or host start that withdraws
the detection meanwhile may find either or both cleared. The remaining error is
about 0.3 tick and 250 Hz, within the plus or minus half a tick and 500 Hz
that pull-in absorbs. On B1I an NH transition
inside a coherent block can move the peak by up to about one bin step, or hide
it when the epoch edges fall mid-block, so a mode 1 handoff can be up to about
500 Hz off and a search may need a retry.

The mode of the handoff is ``CH_MODE.MODE`` when the handoff is computed, the
one the search and the start also read. Handoffs are computed one at a time,
and channels whose detections wait are taken in round-robin order. If the
start is refused for a reason a host GO would get SLVERR for, the channel goes
to IDLE with ACQ_FAIL. The channel enters HANDOFF when the start is taken and
follows the run status from there, as after a host start. A STOP or ACQUIRE
command, or a host start, withdraws a detection that waits. If the start was
already offered, it still goes ahead, and the sequencer then stops the channel
as soon as its run status shows the start.

DMA and records
===============

Record FIFO
-----------

Records are formatted into 64-bit words and queued whole in a record FIFO of
1,024 words. A record enters only while ``CTRL.DMA_EN`` and the ring's EN are
both 1, and is otherwise discarded without being counted. A record that does
not fit in the free space of the FIFO is dropped whole and counted as
RECFIFO_OVERFLOW. The worst burst arrives when all 24 channels produce a
measurement, a symbol and a dump record together, 24 x (7 + 2 + 12) = 504
words, so the FIFO holds twice the worst burst and an AXI stall of 800 cycles
loses nothing.

The level of the FIFO counts the words of every record admitted and not yet
read out for a burst or dropped at the head. ``DMA_FIFO_PEAK`` holds the
highest level reached, so the host can see how close a run came to an
overflow. A write of any value clears it, and the peak then restarts from the
level of that cycle, so it never reads below the words held (as a counter
keeps an increment that meets its clear).

Record formats
--------------

A record starts with a header word. Word k of a record is at byte offset
8k, little-endian.

.. list-table:: Header word, common fields
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - ``[1:0]``
     - TYPE
     - 1 measurement, 2 symbol, 3 dump.
   * - ``[6:2]``
     - CHANNEL
     - Channel number.
   * - ``[14:7]``
     - GEN
     - Channel generation.
   * - ``[29:15]``
     - EPOCH
     - Latched epoch count (measurement), or the epoch count after the last
       epoch of the symbol or integration.
   * - ``[63:30]``
     - \-
     - Type-specific fields below, zero where unused.

.. list-table:: Measurement record, 7 words, ring 0
   :header-rows: 1
   :widths: 10 18 72

   * - Word
     - Bits
     - Content
   * - 0
     - ``[32:30]``
     - MODE.
   * - 0
     - ``[36:33]``
     - Sequencer STATE.
   * - 0
     - ``[44:37]``
     - CH_TAG.
   * - 0
     - ``[49:45]``
     - Flags: GAP, COMB_VALID, PLL_LOCKED, CODE_LOCKED, SC_LOCKED (bit 45
       first).
   * - 1
     - ``[47:0]``, ``[63:48]``
     - Sample index of the epoch sample. C/N0 in 1/256 dB-Hz.
   * - 2
     - ``[31:0]``, ``[46:32]``
     - Tick fraction f. Tick count t.
   * - 3
     - ``[31:0]``, ``[63:32]``
     - B1C phase. B1C cycle count.
   * - 4
     - ``[31:0]``, ``[63:32]``
     - B1I phase. B1I cycle count.
   * - 5
     - ``[31:0]``, ``[60:32]``
     - Combined delay fraction. Combined delay integer, in T_s.
   * - 6
     - ``[31:0]``, ``[63:32]``
     - W_C. W_I.

.. list-table:: Symbol record, 2 words, ring 1
   :header-rows: 1
   :widths: 10 18 72

   * - Word
     - Bits
     - Content
   * - 0
     - ``[30]``
     - KIND, 0 for a B1I symbol and 1 for a B1C data symbol.
   * - 0
     - ``[38:31]``
     - CH_TAG.
   * - 1
     - ``[31:0]``, ``[63:32]``
     - Real and imaginary symbol sums, signed 32 bits.

.. list-table:: Dump record, 12 words, ring 1
   :header-rows: 1
   :widths: 10 18 72

   * - Word
     - Bits
     - Content
   * - 0
     - ``[34:30]``
     - N, epochs in the integration. N is 1 for the first integration after a
       start, wherever the start sample lies in its epoch, unless a lost
       partial sum makes it run on.
   * - 0
     - ``[35]``, ``[36]``
     - B1C and B1I half-cycle steps applied at the dump that began the
       integration.
   * - 0
     - ``[37]``
     - FIRST, the first integration after a start.
   * - 0
     - ``[38]``
     - UNDERRUN, a chip underrun hit the integration.
   * - 0
     - ``[39]``
     - LOST, a partial sum of the integration was dropped.
   * - 0
     - ``[55:40]``
     - Slew count applied at the dump that began the integration, 0 if none.
   * - 1
     - ``[31:0]``, ``[63:32]``
     - W_C and W_I in force during the integration.
   * - 2
     - ``[31:0]``, ``[63:32]``
     - W_K in force. Slew rate applied at the dump that began the integration,
       0 if none.
   * - 3-11
     - ``[31:0]``, ``[63:32]``
     - Real and imaginary integration sums of correlators 0 to 8.

A dump record is written for each integration of a channel whose
``CH_MODE.DUMP_REC_EN`` is 1 when the integration reaches the head of the dump
queue. Words 0 to 2 come from the NCO words that the NCO keeps for the
integration closed by that partial sum. These are the words in force during the
integration, without slew offset, and the slew and steps applied at the dump
that began it. Slew and steps are zero for the first integration after a
start. When the closing partial sum was lost, the integration runs on and the
record carries the words of the partial sum that finally closes it. With the
words, slew and steps in force, the model can reproduce all dumps and latched
phases of a closed-loop run bit for bit.

Rings
-----

Ring 0 takes measurement records and ring 1 symbol and dump records. Records
of one kind keep the order in which they are produced, and the order between a
symbol and a dump record that wait together is free. A ring occupies SIZE words from its base address.
WPTR and RPTR are word offsets. The ring holds
``used = (WPTR - RPTR) mod SIZE`` words and at most SIZE - 1, so WPTR = RPTR
means empty.

* When a record reaches the head of the record FIFO and its ring has fewer
  than its length of free words, it is dropped and counted (MEAS_RING_FULL or
  SYM_RING_FULL) and the ring's FULL status bit is set. The free words are
  SIZE - 1 minus the words from RPTR (the value held in that cycle) to the end
  of the last record accepted for the ring, so records whose bursts still wait
  for their response count as used.
* Otherwise its words are written from WPTR on, wrapping at the end of the
  ring, so a record may be split across the end.
* WPTR moves past a record only when all bursts that carry a word of it have
  had an OKAY response. The host may then read it.
* After each WPTR advance, if THRESH is not 0 and used is at least THRESH, the
  ring's threshold IRQ status bit is set.
* Setting EN from 0 to 1 sets WPTR and RPTR to 0 and clears the status bits.
  Bursts of the ring still in flight then complete without moving WPTR, and
  their records are lost. Clearing EN stops new records for the ring, and
  records already in the FIFO are still written, from offset 0 if EN has been
  set again.

The host advances RPTR after reading. A value of RPTR that lies ahead of WPTR
makes the ring look full or garbled, and avoiding it is up to software.

AXI4 bursts
-----------

The master writes with INCR bursts of 8-byte beats. A burst carries words of
one ring in FIFO order to consecutive addresses, has at most
``DMA_AXI_CFG.MAX_LEN + 1`` beats (16 at most), does not cross a 4 KB address
boundary and does not wrap past the ring end. ``awid`` is the ring number, write
data follows the order of the addresses, and ``wlast`` marks the last beat of
each burst. How words are grouped into bursts and how many bursts are in flight
is free within these rules. Write data may be presented before its address has
been accepted.

Write errors
------------

A response other than OKAY increments DMA_RESP_ERR, sets the ring's ERR status
bit and stops that ring. WPTR stays before the first record that has a word in
the failing burst. Bursts of the ring already issued still complete but do not
move WPTR, and records of the ring that reach the head of the FIFO while ERR is
1 are dropped and counted as ring full. The other ring carries on. When the
host clears ERR, the ring resumes at WPTR with the next record that arrives.
Every response other than OKAY is counted and sets ERR, also for a burst that
could no longer move WPTR.

Conflicts
=========

Wherever two requests can meet on one address or resource, the outcome is
fixed as below, or the order is stated to be free.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests that meet
     - Outcome
   * - AXI4-Lite read and write in one cycle
     - The write executes first, so the read returns the new value.
   * - Shadow commit and dump in one cycle
     - The dump reads the old pending fields. The new commit stays pending,
       since a set wins over the clear, and applies at the following dump.
   * - Host commit and loop commit to one channel
     - Both go through the same pending shadow, field by field. The later
       commit replaces the fields it selects. In one cycle, the loop commit is
       taken first and the host commit second, so the host wins.
   * - Restart and work in flight
     - The slot stops and the generation increments first. Partial sums,
       integrations, symbols, loop updates and commits of the old generation
       are dropped and counted, and the new context is committed only after
       the old work has drained.
   * - GO during a start, or a handoff during a host start
     - A GO during a start is refused. A host GO or STOP cancels a pending or
       running request of the channel, and its result is discarded.
   * - Sequencer stop and host ``NCO_START`` write to one channel in one cycle
     - The stop acts first and the host write second. A GO then queues the
       channel for its new start, and the generation increments twice. A
       STOP write has the effect of a single stop.
   * - Code SRAM write and prefetch of that code
     - Prefetch has the port first. Buffered chips keep the old value, later
       refills see the new one. The changeover chip is not defined.
   * - Host SRAM access and acquisition reads
     - Acquisition reads go first, but a host access that has waited 8
       cycles goes ahead of them, and no new refill read starts until it has
       been granted, which takes at most 3 more cycles. A host access
       therefore waits at most 11 cycles at the port, also behind a busy
       search or all 24 channels restarting at once.
   * - Code-SRAM write waiting for the port and a register read
     - The read executes while the write waits. The write response follows
       once the write has had the port.
   * - Host secondary SRAM access and secondary reads of lnt_dump
     - The dump's reads go first, and a waiting host access goes ahead once 8
       of them have passed it.
   * - Measurement epoch and dump on one sample
     - Both happen. The latch holds the state after the dump, with the new
       words and any step. The measurement and dump records go to different
       rings, and their order in the record FIFO is free.
   * - Code epoch, dump and measurement epoch on one sample
     - The latched epoch count is the incremented one and the tick count has
       wrapped to the new epoch.
   * - Phase register write and dump in one cycle
     - As for a commit, the write applies at the following dump.
   * - Host and sequencer writes of a phase register
     - The later one wins. In one cycle, the host write wins.
   * - EPOCHS write during an integration
     - Taken at the next dump.
   * - Ring write pointer and host read pointer
     - Each is written by one side only. The free space is computed with the
       RPTR value held in the cycle of the check, so a host update in that
       cycle counts from the next record on.
   * - Counter increment and clear in one cycle
     - The counter holds the increment, and the status bit is set.
   * - Counter read and increment in one cycle
     - The read returns either value. The order is free.
   * - IRQ status set and W1C clear in one cycle
     - The bit stays set. The same holds for channel event bits and ring
       status bits.
   * - Host push and sequencer request for the last queue entry
     - The host push takes it, and the sequencer request stays pending.
   * - Result pop and a new result in one cycle
     - The head is removed and the new result is appended.
   * - ARM while the time mark is armed
     - The new compare value replaces the old one once its handshake ends. If
       the old one fires during the handshake, it fires and the new one is
       then armed.
   * - ``SMP_HIST_CFG`` write and the end of a window
     - A window that ends on the sample processed before the write takes
       effect is copied normally, and the restart applies from the next
       sample.

Errors
======

Each loss has a counter and a status bit that can interrupt. Target 1 of the
requirements needs all loss counters to read zero after a run of 20 ms with all
24 channels in joint mode, acquisition running and AXI stalls of up to 800
cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 18 10 42

   * - Error
     - Counter
     - Bit
     - Other effect
   * - Sample meets a full FIFO
     - FIFO_OVERFLOW, SAMPLE_GAP
     - 0, 1
     - Gap flag on the next delivered sample and in measurement records.
   * - Sample-domain reset with the core running
     - SAMPLE_GAP
     - 1
     - As above. The time mark must be programmed again.
   * - Needed chip not in a prefetch buffer
     - CHIP_UNDERRUN
     - 2
     - Last valid chip used, UNDERRUN flag in the dump record.
   * - Partial sum meets a full partial-sum FIFO
     - PSUM_OVERFLOW
     - 3
     - Partial sum lost, LOST flag in the dump record.
   * - Integration meets a full dump queue
     - DUMPQ_OVERFLOW
     - 4
     - The integration is dropped, so it gets no discriminators, loop
       update or dump record.
   * - Loop update after its dump
     - LATE_UPDATE
     - 5
     - Applies at the following dump.
   * - Work or commit of an old generation
     - STALE_DROP
     - 6
     - Dropped.
   * - Measurement epoch while BUSY
     - MEAS_OVERRUN
     - 7
     - Epoch ignored, no records.
   * - Record meets a full record FIFO
     - RECFIFO_OVERFLOW
     - 8
     - Record dropped.
   * - Record meets a full or stopped ring 0
     - MEAS_RING_FULL
     - 9
     - Record dropped, FULL status bit of the ring.
   * - Record meets a full or stopped ring 1
     - SYM_RING_FULL
     - 10
     - Record dropped, FULL status bit of the ring.
   * - AXI4 write response not OKAY
     - DMA_RESP_ERR
     - 11
     - Ring stopped, ERR status bit.
   * - Sample blanked
     - BLANKED
     - 12
     - Sample replaced by zero.
   * - AXI4-Lite access refused
     - REG_REFUSED
     - 13
     - SLVERR, no effect.
   * - Acquisition push refused
     - ACQ_REFUSED
     - 14
     - SLVERR, no request queued.
   * - Start sample already passed
     - none
     - 19
     - Channel stays stopped, START_LATE in NCO_STATUS and in the channel
       events.
   * - Search attempts used up
     - none
     - 19
     - Channel IDLE, ACQ_FAIL event.

BLANKED and REG_REFUSED count normal events as well as faults, so target 1
leaves them out.
