=====================
lnt_meas measurements
=====================

lnt_meas turns each latched measurement epoch into measurement records. When
the NCO announces a full set of latch banks, we copy the 24 bank entries into
our own RAM, release the banks and compute each channel's combined delay on
the way in. Once the copy is complete we send one record per active channel to
the record formatter in lnt_dma, in ascending channel order. The unit also
owns the three measurement registers and raises the MEAS_EPOCH and
MEAS_OVERRUN events.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Port
     - Type
     - Use
   * - clk_core, rst_core_n
     - input logic
     - Core clock and synchronous active-low reset.
   * - latch
     - lnt_latch_if.sink
     - Epoch pulse and sample index, refused-epoch pulse (missed), bank
       window (pending), our busy level (reader_busy), bank read port, bank
       release (done).
   * - chstat
     - lnt_chstat_if.sink
     - Sequencer state, mode in force, lock flags and latest C/N0 per channel.
   * - cfg
     - lnt_cfg_if.sink
     - CH_TAG of each channel and the gap flag (IRQ status bit SAMPLE_GAP).
   * - rec
     - lnt_meas_rec_if.source
     - Measurement records (meas_rec_t) with valid and ready.
   * - reg_bus
     - lnt_reg_if.slave
     - Register window at 0x08000.
   * - events
     - lnt_event_if.meas
     - meas_epoch pulse and meas_overrun count.

Operation
=========

The unit is idle until ``latch.epoch`` pulses. It then goes through three
phases and returns to idle. MEAS_STATUS.BUSY is 1 in all of them, and also
while the latch banks are being written or hold a set (``latch.pending``), so
BUSY rises in the round of the epoch sample.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Phase
     - What happens
   * - COPY
     - Channels 0 to 23 are read from the banks, one per cycle. Each entry is
       written to the entry RAM in the cycle its read data returns, its active
       bit goes into a 24-bit mask, and its tick, fraction, epoch and carrier
       phases enter the delay pipeline. The banks are released with a
       one-cycle ``latch.done`` after the last read returns.
   * - DRAIN
     - We wait for the delay of channel 23 to leave the pipeline and be
       written to the delay RAM. If records are enabled and the mask is not
       empty, the mask is handed to the record stage. Otherwise the unit goes
       back to idle.
   * - EMIT
     - The record stage takes the lowest channel in the mask, reads both RAMs
       and builds the record. It finishes when the mask is empty and the last
       record has been taken.

MEAS_CFG.EN and the sample index are sampled when the epoch pulse arrives, so
one epoch produces either all of its records or none. MEAS_EPOCHS increments
and the MEAS_EPOCH event pulses for every announced epoch, with or without
records.

For example, with all 24 channels active and the sink always ready, the banks
are released 26 cycles after the epoch pulse, the first record is offered
7 cycles later, and the last one leaves 23 cycles after that. BUSY is
therefore 1 for about 60 cycles, well inside the 10,000 cycles between epochs
that are 1,000 samples apart.

Record stage
------------

The record stage reads a RAM only when it knows the record can be stored.
It has a two-entry output buffer and issues a read when the buffer entries
plus the read in flight, less a record leaving in that cycle, are fewer than
two. A ready sink therefore takes one record per cycle, and a stalled sink
stops the reads without losing a record.

The fields of a record come from three places.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Source
     - Fields
   * - Latch bank entry
     - GEN, EPOCH, tick count and fraction, both carrier phases and cycle
       counts, W_C and W_I.
   * - Delay pipeline
     - Combined delay integer and fraction.
   * - Taken when the record is built
     - STATE, MODE, PLL_LOCKED, CODE_LOCKED, SC_LOCKED and C/N0 from chstat,
       CH_TAG from cfg, GAP from cfg.gap. COMB_VALID is 1 when STATE is
       COHERENT.
   * - Taken at the epoch
     - Sample index of the epoch sample.

The record is built one cycle after its RAM read, which is within a few tens
of cycles of the epoch unless the sink stalls. The latched code word (W_K) is
not stored, because the record has no field for it.

Combined delay
==============

The specification defines the combined delay from the 61-bit code delay
``c = 14 ((2046 E + (t mod 2046)) 2^32 + f)``. We never build c. Write 14 f as
``h 2^32 + l``, with h from 0 to 13 and l the low 32 bits. Then

::

   w = 14 (2046 E + (t mod 2046)) + h + floor((l + 2^31 - s) / 2^32)

and the last term is -1, 0 or 1. Every multiply is a shift and a subtract
(2046 = 2048 - 2 and 14 = 16 - 2), and ``t mod 2046`` is found by comparing t
with the nine inner epoch edges of a ten-epoch B1C code period. The fraction
of the result is s itself.

.. list-table:: Delay pipeline
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Registers
   * - 1
     - Tick within the epoch, 2046 E, 14 f and s.
   * - 2
     - Ticks into the frame, the rounding sum ``l + 2^31 - s`` (34 bits
       signed) and h.
   * - 3
     - 14 times the ticks, and h plus the rounding carry.
   * - 4
     - w, which lies between -1 and 515,592,000.
   * - 5
     - w reduced modulo 515,592,000 by adding or subtracting the frame once.

Because w can only be one step outside the frame, the reduction needs no
divide. Some worked cases, all in T_s:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Latched state
     - c
     - s
     - Combined delay
   * - E = 0, t = 0, 14 f near 0.2
     - 0.2
     - 0.9
     - 515,591,999.9
   * - E = 0, t = 0, f = 2^31
     - 7.0
     - 0.5
     - 7.5 (tie, rounded up)
   * - E = 0, t = 0, f = 0
     - 0.0
     - 0.5
     - 0.5 (tie, rounded up)
   * - E = 17,999, t = 2,045, f = 2^32 - 1
     - 515,591,999.99...
     - 0.0
     - 0.0 (wrapped)
   * - E = 9, t = 20,459, f = 0
     - 286,426
     - 0.25
     - 286,426.25

Registers
=========

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - Offset
     - Register
     - Access
     - Implementation
   * - 0x000
     - MEAS_CFG
     - RW
     - Bit 0 EN. Sampled at each accepted epoch.
   * - 0x004
     - MEAS_STATUS
     - RO
     - Bit 0 BUSY, 1 from the round of a taken epoch until the unit is idle
       again.
   * - 0x008
     - MEAS_EPOCHS
     - RO
     - Taken epochs, wrapping at 2^32. Refused epochs are not counted.

Any other offset in the window, a partial strobe, an unaligned address and a
write to a read-only register are answered with SLVERR. The response comes
one cycle after the request.

Overruns
========

The decision is made in the latch of lnt_nco, at the round that takes the
epoch sample. We drive ``latch.reader_busy`` while we are out of idle, and the
latch takes the epoch only when its banks are free and reader_busy is 0, which
is exactly when BUSY is 0. Otherwise it pulses ``latch.missed`` one cycle
later, and we count that pulse on ``events.meas_overrun``. No record comes
from a refused epoch, and MEAS_EPOCHS does not change.

An epoch in the sample right after a taken one finds the banks still being
written and is refused the same way. Because the latch only announces a set
it took while we were idle, ``latch.epoch`` never arrives while we are busy,
and at most one epoch is refused per round, so meas_overrun is 0 or 1.

Checks
======

The checker lnt_meas_chk is bound to every lnt_meas instance, and
lnt_fifo_chk is bound to the output buffer of the record stage.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Properties
   * - Latch banks
     - The epoch is a one-cycle pulse and only comes while the banks are free
       and the unit is idle.
       Done only releases held banks, and the banks are released within 64
       cycles. Read data follows a read by one cycle. Reads happen only while
       BUSY and the banks are held. A latched active entry has an epoch below
       18,000 and a tick below 20,460.
   * - Epochs
     - meas_epoch follows an epoch pulse and meas_overrun a missed pulse, each
       by one cycle. A missed epoch found BUSY at 1, and the banks only start
       a set while BUSY is 0. BUSY is the OR of the unit's own phases and the
       bank window. The unit leaves idle only after an epoch pulse, and when
       BUSY falls every expected record has been sent.
   * - Records
     - Valid is known and is held with a stable record until taken, and only
       while BUSY. Each record belongs to a latched active channel of an epoch
       with records enabled, and comes out in ascending channel order. The
       latched fields and the sample index match the bank entry and the
       epoch. COMB_VALID is set exactly in COHERENT.
   * - Combined delay
     - The fraction equals s from the record's carrier phases, the integer is
       below 515,592,000, and the combined delay minus the code delay, taken
       modulo the frame, lies in (-T_s/2, T_s/2].
