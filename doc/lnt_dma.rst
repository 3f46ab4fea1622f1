======================
lnt_dma record output
======================

lnt_dma turns measurement, symbol and dump records into 64-bit words, queues
them whole in a 1,024-word record FIFO and writes them to two rings in system
memory through an AXI4 write master. Ring 0 takes measurement records and
ring 1 takes symbol and dump records. The record layouts, the ring rules and
the registers are those of the interface specification ("DMA and records" and
"DMA registers"). This note explains how the unit meets them and where it
makes choices that the specification leaves free.


Structure
=========

A record passes five submodules in turn.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - lnt_dma_format
     - Picks one record at a time from the three inputs, decides whether it
       enters the record FIFO and writes its words, one per cycle
   * - lnt_dma_recfifo
     - The 1,024 x 64 word RAM (lnt_ram_1r1w), its space accounting and a
       side queue of record types
   * - lnt_dma_plan
     - Checks the ring of the record at the FIFO head for room, then drops the
       record or cuts it into bursts
   * - lnt_dma_ring
     - One per ring. Tracks bursts until their response, moves WPTR, holds
       ERR and FULL, raises the threshold event
   * - lnt_dma_axi
     - Address queue, write-data reader and buffer, response demultiplexer
   * - lnt_dma_regs
     - The register window at 0x0A000
   * - lnt_dma_queue
     - Small flop FIFO with its head in a register, used for the address,
       write-data and response-tracking queues

lnt_dma_pkg holds the widths, the record type codes and the burst command
types that these modules share.


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Port
     - Type
     - Use
   * - ``clk_core``, ``rst_core_n``
     - in
     - Core clock and synchronous reset
   * - ``meas_rec``
     - lnt_meas_rec_if.sink
     - Measurement records from lnt_meas
   * - ``sym``
     - lnt_sym_if.sink
     - Symbol sums from lnt_dump
   * - ``dump_rec``
     - lnt_intg_if.sink
     - Copies of the integrations of channels with ``DUMP_REC_EN`` set, from
       lnt_dump
   * - ``cfg``
     - lnt_cfg_if.sink
     - ``ctrl.dma_en`` only
   * - ``reg_bus``
     - lnt_reg_if.slave
     - DMA register window
   * - ``events``
     - lnt_event_if.dma
     - RECFIFO_OVERFLOW, MEAS_RING_FULL, SYM_RING_FULL and DMA_RESP_ERR counts,
       MEAS_RING_THR and SYM_RING_THR pulses
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - flat
     - AXI4 write channels, named and sized as at lnt_top


Formatter
=========

The formatter serves its inputs round robin, starting after the input it
served last. It does not copy a record. It keeps the input waiting while it
reads the record word by word from the interface, and acknowledges it together
with the last word, so every source must hold its record stable while valid is
high (the checker asserts this). A record of L words takes L + 1 cycles, and a
refused record takes two.

A record is refused without a count while ``CTRL.DMA_EN`` or the EN bit of its
ring is 0. It is refused and counted as RECFIFO_OVERFLOW when its length is
more than the free space of the FIFO. Otherwise its whole length is reserved in
the cycle it is picked, and its words follow. A waiting record is taken after
at most one record of each other input, so an input waits about 25 cycles per
record at worst, also while the FIFO is full.

Symbol and dump records both go to ring 1. When both inputs are waiting, their
order in the ring is the arbitration order, not necessarily the order in which
lnt_dump produced them.


Record FIFO
===========

The FIFO counts reserved words, so its free space is already short by the
words of a record that is still being written. The type of a record is queued
in a 512-entry side queue when its last word is written. The planner only sees
a record once its type is at the head of that queue, which means all of its
words are in the RAM. We need no record lengths or ring tags in the word RAM,
because the type gives both (measurement 7 words on ring 0, symbol 2 and dump
12 on ring 1).

The read side has two operations. A read takes the next word for the write
channel, and a skip frees the words of a dropped record in one cycle. Both run
in FIFO order from the data reader, so space is always freed from the oldest
word on.

The peak register (``DMA_FIFO_PEAK``) tracks the level after each cycle's
reservation and release, so it includes the words of a record still being
written. A host write loads it with that same level rather than zero, which
keeps the peak at or above the level at all times. The compare sits behind
the 11-bit level sum, a short path at 400 MHz.


Burst planner
=============

The planner handles one record at a time in three steps plus one cycle per
burst.

1. It takes the type from the head of the side queue.
2. It computes the words in use, ``(alloc - RPTR) mod SIZE``, with the RPTR value
   held in that cycle, together with the start address ``BASE + 8 alloc`` and
   the words left before the ring end.
3. It keeps the record if ``used + L < SIZE`` and the ring's ERR is clear, and
   drops it otherwise, counting MEAS_RING_FULL or SYM_RING_FULL and setting
   FULL. A drop is passed to the data reader as a skip.

Here ``alloc`` is the allocation pointer of the ring, the offset just past the
last record accepted for it. It runs ahead of WPTR by the records whose bursts
are still waiting for a response. We check room against it rather than WPTR,
because a check against WPTR would let a new record overwrite words that the
host has not yet read while earlier bursts are in flight. With no burst in
flight the two are equal.

A kept record is cut into bursts. Each burst is as long as the shortest of the
words left in the record, ``MAX_LEN + 1``, the words to the next 4 KB boundary
and the words to the ring end. A burst never holds words of two records. For
example, a dump record that starts 5 words before the end of a ring goes out
as a 5-beat burst at the end and a 7-beat burst at the base. Each burst goes
into the address queue, the write-data queue and its ring's tracker in the
same cycle, and the planner waits while any of them is full. Because the next
room check needs the allocation pointer that the current record leaves, records
are not planned in parallel. The planner still keeps ahead of the write channel,
since a record takes three cycles plus one per burst.

The ring settings are read at step 2. A ring whose allocation pointer lies at
or beyond a SIZE written while the ring was disabled cannot place a record, and
its records are dropped as ring full until the ring is enabled again.


Rings and write pointers
========================

Each ring tracks up to eight bursts from planning to response, in a queue,
because AXI4 returns the responses of one ID in order. An entry carries a
record-end flag and the offset after the burst. When the response is OKAY and
the flag is set, WPTR moves to that offset. After each move, the ring compares
the words in use with THRESH and raises the threshold event if THRESH is not 0
and it is reached.

A response other than OKAY counts DMA_RESP_ERR and sets ERR. Every burst of
the ring still tracked at that moment becomes stale, and so does every burst
planned while ERR is set. A stale response never moves WPTR. Records that reach
the planner while ERR is set are dropped as ring full. When the host clears
ERR, the allocation pointer goes back to WPTR, so the next record is written
where the failed one began.

Setting EN from 0 to 1 makes all tracked bursts stale in the same way and sets
WPTR and the allocation pointer to 0 (RPTR is cleared in the register block).
Records that were already in the FIFO are still written after the re-enable,
from offset 0. The record being planned at that moment is lost with the bursts
in flight, because its place was computed for the old ring.

A stale burst may fail too. It then sets ERR like any other, so the host sees
every write error.

Queue entries cannot be changed in place, so a bulk marking loads a counter
with the number of entries queued at that moment. The next responses are stale
while the counter is not zero. A record whose planning spans a restart keeps
its remaining bursts stale and leaves the allocation pointer alone. The next
room check clears that mark.

BUSY reads 1 while the ring has a tracked burst, from planning to response.


AXI4 master
===========

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Behavior
   * - ``awid``
     - Ring number, 0 or 1
   * - ``awlen``
     - 0 to ``MAX_LEN``, at most 15
   * - ``awsize``, ``awburst``
     - 3 (8 bytes) and INCR
   * - ``awcache``, ``awprot``
     - From ``DMA_AXI_CFG``, taken when the burst is planned
   * - ``wstrb``
     - 8'hFF
   * - ``bready``
     - Low in reset, high from the first cycle after it

The address queue and the write-data queue drain independently, so write data
can lead its address when the slave holds ``awready`` low. AXI4 allows this,
and the master never waits for ``awready`` before it raises ``wvalid``, which
AXI4 forbids. The write-data reader reads the record FIFO into a four-beat
buffer on credit. The credit counts a read in flight and ignores ``wready``,
so no path runs from ``wready`` to the RAM read enable, and the buffer still
sustains one beat per cycle. Every AXI output comes straight from a register.

At most four bursts wait for the address channel, and at most eight bursts per
ring are between planning and response.

A response whose ID is not 0 or 1, or that arrives for a ring with no tracked
burst, is accepted and ignored. After a core reset this takes the responses of
abandoned bursts, but only while no new burst of that ID is tracked. The
interconnect must be reset with the core domain, as the specification says.


Registers
=========

The window is decoded as in the specification. Writes that act on ring state
are passed to the rings as one-cycle pulses.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Write
     - Effect
   * - ``DMA_RING_CTRL`` EN 0 to 1
     - WPTR, RPTR and the allocation pointer to 0, ERR and FULL cleared,
       tracked bursts stale
   * - ``DMA_RING_STATUS`` bit 0
     - ERR cleared, the ring resumes at WPTR
   * - ``DMA_RING_STATUS`` bit 1
     - FULL cleared
   * - ``DMA_FIFO_PEAK``, any value
     - Peak restarted from the present FIFO level

A set of ERR or FULL in the cycle of its clear wins, as for the IRQ status
bits. Besides the refusals that the specification lists, a write of
``DMA_RPTR`` with a value not less than SIZE is refused, since no ring can hold
such a pointer.


Events and timing
=================

The counts and pulses on ``events`` come from registers. A drop at a full ring
shows one cycle after the decision, a response error two cycles after the
response handshake, and a threshold pulse one cycle after WPTR changes.

With a memory that is always ready, 24 records of each kind offered at once
(504 words) pass through the record FIFO in about 600 cycles.


Checker
=======

lnt_dma_chk is bound into lnt_dma (rtl/chk/lnt_bind_dma.sv), and lnt_fifo_chk
into every lnt_dma_queue.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Properties
   * - Inputs
     - Each source holds valid and its record until the acknowledge
   * - Address channel
     - Payload stable while ``awvalid`` and not ``awready``, fixed size and
       burst type, ``awlen`` below 16, aligned address, ID 0 or 1, no 4 KB
       crossing
   * - Write channel
     - Payload stable while ``wvalid`` and not ``wready``, full strobes,
       ``wlast`` exactly on the last beat of the matching burst, also when data
       leads the address
   * - Reset
     - ``awvalid``, ``wvalid`` and ``bready`` low after a reset cycle, and
       ``bready`` high out of reset
   * - Planner
     - Burst length within ``MAX_LEN + 1`` and burst inside the ring as the
       room check saw it
   * - Record FIFO
     - Reserved level at most 1,024 and never below the words held, no read
       past the written words, read data equal to a model of the written
       words, peak level at most 1,024 and never below the level, falling
       only at a host write, which loads the level
