==========================
lnt_acq acquisition engine
==========================

lnt_acq captures 4.096 ms of the sample stream into the snapshot SRAM and
searches it for one code over a grid of Doppler bins and code hypotheses. The
snapshot is replayed at one group of five samples per cycle into 512 complex
accumulators, one per hypothesis, and the coherent block magnitudes are summed
into a 512-entry non-coherent RAM while the next block runs. The search rules,
registers and request handling are those of the interface specification
("Acquisition" and "Acquisition registers"). This note explains how the unit
meets them and where it makes choices that the specification leaves free.


Structure
=========

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - lnt_acq_regs
     - The register window at 0x09000, push refusals, STATUS and the result
       registers
   * - lnt_acq_queue
     - Four-entry request queue, round robin over pending channels, cancel
   * - lnt_acq_results
     - Four-entry result FIFO of host requests
   * - lnt_acq_ctrl
     - Search sequencing: capture, code copy, bins and passes, peak test,
       confirmation, cancel
   * - lnt_acq_align
     - Carries the detected code phase to the confirmation snapshot
   * - lnt_acq_front
     - Mixer to the center, 5:1 sum, requantizer and snapshot writes
   * - lnt_acq_replica
     - Code copy through the chip port, the 320 x 32 code RAM, two feeds and
       the live and next 512-tap replica registers
   * - lnt_acq_feed
     - Walks the code copy one half-tick per advance with two words buffered
   * - lnt_acq_replay
     - Reads the snapshot at one group per cycle, Doppler wipe-off, replica
       advance, block boundaries
   * - lnt_acq_corr
     - The 512 complex accumulators and the dump bank
   * - lnt_acq_noncoh
     - Drains the dump bank through the magnitude pipeline into the
       non-coherent RAM (512 x 32) and offers final sums to the peak list
   * - lnt_acq_peak
     - Peak list and the serial peak test

lnt_acq_pkg holds the sizes, the request, outcome and result types, the
register offsets and the wipe-off table (the one of "Carrier wipe-off", written
as a function of the index).


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Port
     - Type
     - Use
   * - ``clk_core``, ``rst_core_n``
     - in
     - Core clock and synchronous reset
   * - ``smp``
     - lnt_smp_if.monitor
     - The delivered sample stream (``valid && ready``), watched during a
       capture. Reads ``i``, ``q``, ``index`` and ``gap``.
   * - ``cfg``
     - lnt_cfg_if.sink
     - ``ctrl.acq_en`` and, for sequencer requests, ``chan[c].mode``,
       ``code_b1i`` and ``code_pilot``
   * - ``reg_bus``
     - lnt_reg_if.slave
     - Acquisition register window. The response follows the request by one
       cycle, and ``req_ready`` is 1 out of reset.
   * - ``chips``
     - lnt_chip_req_if.source
     - Code word reads through lnt_code_mem, 32 chips per word, and the
       lengths of the code-table entries (``entry_b1i``, ``entry_b1c``)
   * - ``search``
     - lnt_search_if.acq
     - Requests of the channel sequencers and their results
   * - ``loop_params``
     - lnt_shadow_if.params
     - ``f_tick`` advances the replica, ``f_sc`` gives the B1I center
   * - ``events``
     - lnt_event_if.acq
     - ``acq_refused`` (one count per refused push, one cycle after the
       access) and ``acq_done`` (one-cycle pulse, one cycle after a host
       result enters the result FIFO)

``search.take`` pulses in the cycle the request enters the queue, and the
sequencer is expected to drop ``pending`` from the next cycle on.
``search.res_valid`` is a one-cycle pulse. ``search.step_ok`` follows ACQ_DOPP_STEP
and ACQ_GRID from the cycle after the write.


Capture
=======

The front end takes a delivered sample per cycle at most and works in four
registered stages: the wipe-off with the phase of the sample, the five-sample
sum, the requantizer and the packing of four groups into a snapshot word (group
g in byte ``g mod 4``, I in the low nibble). The phase runs from 0 at S0 and
steps by the center word per captured sample. A sample with the gap flag is
dropped, the sample counter and phase return to zero, and the next delivered
sample is S0 again. The words of the abandoned capture are simply written over.
A capture of 163,840 samples takes 1.64 M cycles at one sample per
ten-cycle round.

Code copy
=========

When a search begins, the engine reads the whole code of its entry (64 words
for B1I, 320 words for B1C) through the chip port into its own 320 x 32 code
RAM (lnt_ram_1r1w). The reads are issued back to back, as the port accepts
them, while the snapshot is captured, so the copy is always complete long
before the replay starts. The replay never uses the chip port, which means it
never stalls and never takes port cycles from prefetch refills. The
confirmation search of a sequencer request reuses the copy.

A host rewrite of the code table or of the code words after the copy has no
effect on the request. A rewrite of the entry during the copy itself (the
first few hundred cycles of the capture) gives a mix of old and new words, in
the same way as a code write to a channel in use.

A push is refused when the entry's length does not match the BOC bit, so the
engine needs the code table's lengths. lnt_chip_req_if carries them from
lnt_code_mem as two 64-bit vectors, ``entry_b1i`` (entry e holds 2,046
chips) and ``entry_b1c`` (10,230 chips). The search uses the length given by
the BOC bit, L_a = 2,046 or 20,460 ticks.


Replay
======

A pass replays the groups of its coherent blocks at one per cycle, 32,000
groups for COH = 0, 1 and 3 and 24,000 for COH = 2. The groups past the last
block are never read. The replay pipeline has three stages:

#. The group counter reads the snapshot word, and the phase accumulators step
   by ``5 W_b`` (the Doppler wipe-off) and by ``5 LOOP_F_TICK`` (the replica
   position). A carry out of bit 31 of the replica fraction is one hypothesis
   of advance.
#. The group's nibbles are wiped off to ``z_g``, and ``z_g`` and ``-z_g`` are
   registered. In the same cycle the live replica register shifts by one tap
   when the replica advances, or takes the preloaded taps of the pass on its
   first group.
#. Each of the 512 lanes adds ``z_g`` or ``-z_g`` by the sign of its tap. On
   the last group of a block the sums go to the dump bank, and the next group
   starts a new block from zero.

Lane j holds hypothesis ``s + j``, where s is the pass's first hypothesis, so
on every advance the register shifts toward lane 0 and the feed supplies the
tap of hypothesis ``s + 512 + u``. With ``|q| <= 8`` and ``|COS| + |SIN| <= 4``,
``|z_g| <= 32`` and a block sum stays below 2^20, so the accumulators are 21
bits wide.

The replica moves by at most one hypothesis per group. The increment of
``u_g`` is exactly as specified while ``5 * LOOP_F_TICK < 2^31`` (LOOP_F_TICK
below 429,496,730, about twice the nominal rate), and it is limited to one
above that. ``LOOP_F_TICK`` is read when each search begins (the confirmation
search reads it again).

Two feeds walk the code copy. While a pass runs on the live feed, the other
feed preloads the 512 taps of the next pass into the next register, which
takes about 530 cycles. When the next pass starts, the next register is loaded
into the live register and the feeds swap roles, because the preloading feed
has stopped exactly at the position the live feed of the new pass needs. A
feed holds the word of its position and the following word. A word lasts at
least 60 advances, and a refill takes two cycles, so an advance every cycle
never waits.

The passes of a search therefore follow each other with a gap of a few cycles.
A B1I search of B bins takes about ``1.64 M + B * 8 * 32,004`` cycles and a B1C
search ``1.64 M + B * 80 * 32,004`` cycles, plus about 2,100 cycles for the
last drain and the peak test.


Non-coherent sums
=================

After a block the dump bank shifts one lane toward lane 0 every four cycles
into the magnitude pipeline, so a bank drains in 2,048 cycles, well within the
8,000 cycles of the shortest block. The pipeline splits each 20-bit magnitude
into two 10-bit halves and forms the square from three registered partial
products. ``Re^2 + Im^2 < 2^41``, so ``m < 2^31`` and the specified limit
never applies, and the sum of four 1 ms blocks or two 2 ms blocks stays below
2^31 too. The first block writes ``m``, later blocks read, add and write back.
After the last block the sum is final and goes to the peak list with its
hypothesis (``s + j``, wrapped modulo 2 L_a in the confirmation pass and
skipped past the last hypothesis in the last pass of a search) and its bin.


Peak list and peak test
=======================

The list keeps its entries in the order they entered, so the oldest is always
the lowest. A candidate takes three registered steps: the distances and value
compares against all entries, the neighbourhood and the smallest entry, and
the update, in which the survivors move down in order and the new entry goes
last. Candidates come every four cycles, so each one sees the list its
predecessor left.

When the list is full and no entry is a neighbour, V_h replaces the smallest
entry if it is larger. Of several smallest entries of equal value, the oldest
is replaced.

At the end of a search the peak (the largest entry, the oldest on a tie) and
the second peak are found by a scan of the four entries each, and
``second * RATIO`` is formed by sixteen shift-and-add steps before the compare
with ``peak * 256``.


Requests and results
====================

At most one request enters the queue per cycle. A host push takes the entry
when it coincides with a sequencer take. The queue-full and host-limit checks
of a push use the counts held before the cycle of the access. A sequencer
request is built in the cycle of its take from ``cfg.chan[c]``, the
acquisition registers and ``loop_params.f_sc``. For a request after a loss,
the queue keeps ``d_last`` and BINS, and ``DOPP_START`` is computed when the
search begins. A channel in mode 1 searches its B1I entry without BOC at center
``-LOOP_F_SC``. Every other mode searches the pilot entry with BOC at center 0.

``CTRL.ACQ_EN`` gates the start of every search, the confirmation included. A
search that runs when ``CTRL.ACQ_EN`` is cleared runs to its end.

A sequencer request whose first search does not detect gets
``search.res_valid`` with ``detected`` 0 and the first search's code phase,
Doppler and S0. A detected first search is followed by the confirmation, and
its outcome is reported with the confirmation's code phase, Doppler and S0.

A cancel removes the channel's queued request in the same cycle. A running
search of the channel stops its capture and replay, the engine waits until its
pipelines are empty (at most one bank drain, about 2,100 cycles), and no result
is given.


Confirmation
============

The confirmation search has 5 bins of step ``DOPP_STEP >> 1`` with
``DOPP_START = W_d - 2 * (DOPP_STEP >> 1)``, where W_d is the detected bin's
word, and one pass of 512 hypotheses. The fresh snapshot starts at S0', about
one search time after the first snapshot's S0, and by then the detected code
phase h has moved on by ``(S0' - S0) * LOOP_F_TICK / 2^31`` half-ticks. The
pass is therefore centered on the carried phase

::

   D   = ((S0' - S0) * LOOP_F_TICK) mod (2 L_a * 2^31)
   h_c = (h + floor((D + 2^30) / 2^31)) mod 2 L_a

and covers ``(h_c - 256 + k) mod 2 L_a`` for k from 0 to 511. For example, a
B1I detection at h = 2001 with S0 = 4 and a confirmation snapshot at
S0' = 934,580 gives h_c = 3492. Without the carry the window would miss the
signal, because the first search itself takes tens of code periods plus a
fraction. lnt_acq_align reduces D bit by bit over the 48 bits of the
difference (a doubling and two conditional subtractions per bit, about 250
cycles after the capture). The tick is added as the remainder doubles, in
three slices over three cycles, and the subtractions only touch the bits from
2^31 up, so no carry crosses more than 18 bits in a cycle. The code Doppler is left out, which moves the phase
by about 13 half-ticks per second of search at 5 kHz, well inside the window.


Checks
======

lnt_acq_chk (bound by lnt_bind_acq) asserts the queue and peak-list order, the
host limit and the result FIFO bounds, one take per cycle and never beside a
push or a cancel, one outcome per request and only for the request that runs,
the chip-port hold and that the port is used only by the copy, the single
snapshot port, that a pass starts with its taps preloaded, that the live feed
holds its words ahead of use, that a bank is drained before the next block
ends and the spacing of peak-list candidates. The result FIFO has the shared
FIFO scoreboard (lnt_fifo_chk).
