=======================
lnt_disc discriminators
=======================

lnt_disc turns every integration that lnt_dump completes into one
discriminator record for the channel sequencer. The record carries the PLL,
FLL, one-epoch FLL, DLL and subcarrier errors, C/N0 and the two lock metrics,
together with the
integration's own fields and its wiped prompts. All angles, magnitudes and
ratios come from one pipelined CORDIC that accepts a vector every cycle. The
powers are exact integer squares, and the smoothed lock sums of each channel
are kept exactly in a RAM.

A record may start only in phase 0 of a free-running 16-cycle period. From
then on every step of the record happens at a fixed offset, and the offsets of
the CORDIC issues are all different modulo 16. Two records are always a whole
number of periods apart, so they never ask for the CORDIC, the power unit or
the smoothing chain in the same cycle, and we need no arbitration. A record's
results collect in one of eight slots and leave in the order the integrations
came in.


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Port
     - Type
     - Use
   * - clk_core, rst_core_n
     - input
     - Core clock and synchronous reset
   * - intg
     - lnt_intg_if.sink
     - Integrations from lnt_dump
   * - disc
     - lnt_disc_if.source
     - Discriminator records to lnt_chan_seq, and back from it the channels
       whose records it still holds (seq_busy)
   * - seqctl
     - lnt_seqctl_if.sink
     - single_epoch and pilot_confirmed of every channel
   * - reg_bus
     - lnt_reg_if.slave
     - The discriminator register window at 0x05000


Operation
=========

Start and front end
-------------------

A record starts when the period is in phase 0, an integration is offered, the
next slot is free and the integration's channel is not busy. The integration is not copied. We read it in place on
offsets 0 to 3 while the source holds it, and take it (ready high) on offset 3.
This saves an input register of nearly 1,000 bits and is safe because a
valid/ready source must hold its data until it is taken.

The sequencer levels are sampled in the start cycle, three cycles before the
take. They only change when the sequencer handles the channel's previous
record, and the interlock below makes sure that this has happened, so the
difference can not be seen at the ports. The start cycle fixes the PLL prompt
(pref_pilot), the PLL type (pll_four_quadrant) and the DLL code as the
specification's source table gives them.

Integrations of one channel are taken one at a time. In normal operation they
are at least an epoch apart, but when lnt_chan_seq or the dump queue's output
has stalled, the queue can hold two or more integrations of one channel back
to back. The one-epoch FLL row, the smoothed lock sums and the sequencer's
histories and states are all read-modify-write per channel, and the sequencer
levels must already reflect the previous record. So a channel is busy from
its record's start here until lnt_chan_seq has passed the record's loop
request to lnt_loop (or withdrawn it). lnt_disc keeps a flag per channel from
the start to the give, and lnt_chan_seq returns one from its take to the
request's leave on ``disc.seq_busy``. Both change on the give edge, so there is
no gap between them. An integration of a busy channel waits at the head of the
queue with ready low, and the integrations behind it wait too, because the
queue keeps its order. The wait is about 110 cycles for the previous record to
pass through lnt_disc and lnt_chan_seq's pipeline, plus the time lnt_loop
needs for the requests ahead of it (47 to 50 cycles each). The hold never
fires in normal flow, where a channel's integrations are an epoch or more
apart, so the rate of one record per period is kept for every other case.

The combined pilot prompt is formed in two cycles, first 3 P_boc6 and then
``P_pilot +- (3 P_boc6) >>> 3``. It is kept at 33 bits because its magnitude can
reach 1.375 x 2^31. The record carries its low 32 bits as prompt_c_re and
prompt_c_im.

Schedule
--------

Offsets count from the cycle after the start. The table lists the shared units.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Offset
     - Step
     - Result
   * - 0
     - CORDIC: B1I prompt. Power: B1I prompt
     - Four- and two-quadrant angle of P_I, at 45
   * - 1
     - CORDIC: early sum. Power: noise sum
     - Magnitude of E, at 46
   * - 2
     - CORDIC: late sum. Power: combined pilot prompt
     - Magnitude of L, at 47
   * - 0 to 2
     - Operands of E, L and P of the FLL code and of the previous sums
     - S of the one-epoch FLL, at 7
   * - 3
     - CORDIC: FLL cross and dot. Integration taken, previous sums written
     - e_fll, at 48
   * - 4
     - CORDIC: combined pilot prompt
     - Angle of P_C, e_pll and e_sc_noncoherent, at 49
   * - 8
     - CORDIC: S
     - e_fll_long, at 53
   * - 10
     - State RAM read
     - Smoothed sums of the channel, held from 12
   * - 12 to 15
     - Operands of the smoothing chain, one sum per cycle
     - Registered for 13 to 16
   * - 13 to 16
     - Smoothing chain, one sum per cycle
     - Updated sums at 18 to 21
   * - 20
     - Pbar - Nbar
     - Excess at 22
   * - 19, 22
     - Level of Nbar, then of Pbar - Nbar
     - C/N0 at 32
   * - 22
     - CORDIC: Ibar / Pbar
     - pll_metric, at 67
   * - 23
     - CORDIC: Jbar / (Pbar - Nbar). State RAM write
     - sc_metric, at 68
   * - 53
     - CORDIC: (abs E - abs L) / (abs E + abs L)
     - dll, at 98

The CORDIC issues use the residues 0 to 8 of the period. The DLL operands are
ready on offset 48, which falls on the residue of the B1I prompt, so they wait
five cycles for residue 5. The package lnt_disc_pkg holds the issue offsets,
and an elaboration check refuses a set of offsets that collide. The last
result is written on offset 98, so the record is offered on offset 99, 100
cycles after the start.

One-epoch FLL
-------------

lnt_disc_fll keeps, for each channel, the early, prompt and late sums of the
FLL code of the channel's latest record, with its generation, its epoch tag
plus one, its prompt choice and whether it was one epoch long. The row is read
on the start cycle and again on offsets 0 and 1, so the RAM holds it on its
output through the three product offsets without a copy, and the new row is
written on offset 3. The next read of that channel is at least a period later.

On offsets 0, 1 and 2 the early, late and prompt sums and the matching
previous sums are selected and registered. The integration is read in place
from lnt_dump's queue, so this register keeps its wide fan-out away from the
multipliers. When the previous row does not qualify (another generation, a gap
in the tags, a record longer than one epoch, a change of prompt, or a first
record), the previous sums are registered as zero, so S is 0 and the CORDIC
gives an angle of 0 with no special case.

``S = sum of X_k conj(X_k-1)`` over the three codes is then formed exactly in
four stages, with dot as its real part and cross as its imaginary part:

#. Each 28-bit sum is cut into a signed top piece of 10 bits and two unsigned
   pieces of 9 bits, and the four real products (Re Re, Im Im, Im Re, Re Im)
   give 36 partial products of at most 10 x 10 bits.
#. The partial products are added by weight (2^0, 2^9 up to 2^36) into five
   25-bit class sums for dot and five for cross. The first code loads the
   class sums and the other two add to them.
#. The low 29 bits of S are added from the classes, with a carry of two bits,
   and beside them the high part of the classes without that carry.
#. The carry is added to the high part, and S is sign extended from 58 bits.

S is complete on offset 7 and waits for the free CORDIC residue 8. The result
is the two-quadrant angle shifted right by one. The operand register holds a
separate, kept copy of both pieces for each of the 36 partial products, so
every register bit drives one multiplier and no buffer tree sits in front of
the partial products.

We keep only 28 bits of each sum. A one-epoch sum is two wrapped 26-bit
partial sums, and P_C adds 3/8 of one more, so every sum that can take part is
below 2^27 in magnitude. Sums of longer records are truncated, but they never
take part.

Slots and backpressure
----------------------

The context of a record (its fields, flags and prompts) is written into its
slot at the take, and each result is written into the slot named by the tag
that travels with it through the CORDIC. A flag per result marks the slot
complete. The oldest slot is offered once it is complete, and a slot is freed
when its record is taken. None of the pipelines ever stalls. When lnt_chan_seq
holds ready low, the slots fill and new records simply do not start. Eight
slots cover the 100-cycle latency at one record per period, where seven would
do. The slot number wraps as a power of two.


CORDIC
======

The CORDIC works in vectoring mode, circular for angles and magnitudes and
linear for ratios. Its inputs are 66-bit signed values, wide enough for the
64-bit FLL sums and the smoothed powers.

Scaling
   In the first three stages the vector is shifted by a power of two so that
   the larger of its components has its leading one at bit 29 of a 34-bit
   working word. The leading-zero count is taken from the OR of the one's
   complement magnitudes, which needs no adder. An issue may add a hint to this
   OR. The early and late sums each carry the other as the hint, so both are
   scaled alike and their magnitudes can be compared.

Fold
   A vector with negative x is negated. Its angle starts at half a cycle, and a
   ratio is unchanged.

Iterations
   Twenty iterations drive y to zero, with one add on each of x, y and z per
   iteration. The angle steps are atan(2^-i) in 2^-32 cycle, and the linear
   steps are 2^(31-i) in ratio units. Each iteration takes two stages. The
   first adds the low 17 bits of each word and registers the carries, and the
   second adds the high 17 bits. The direction of the next iteration is the
   sign of y, so it waits for the whole carry, and one 34-bit carry chain with
   the direction's fan-out in front of it did not fit in a 2.5 ns period. The
   direction and the linear flag would each load about a hundred bits of an
   iteration. We register them in six copies, one for each half of x, y and
   z, and mark the copies to be kept, so that the carry chains start without
   a wide fan-out. The CORDIC takes 45 cycles from issue to result.

Format
   The output stage gives the four-quadrant angle, the two-quadrant angle, the
   saturated ratio and the magnitude (with the CORDIC gain of 1.6468, which
   cancels in D). Vectors on an axis get their exact angle, a zero vector gives
   0, and a zero denominator gives a ratio of 0. The two-quadrant angle turns
   the four-quadrant one by half a cycle when Re < 0, which is a flip of bit
   31, and clamps the result to a quarter cycle so that the CORDIC error can
   not carry it over the edge.

The non-coherent subcarrier error needs no extra hardware. For a 32-bit angle
difference x, ``w(x) = x - round(2x)/2`` is bits 30 to 0 of x, sign-extended.
For example x = 0x4000_0000 (a quarter cycle) gives 0xC000_0000, minus a
quarter, as the range [-1/4, 1/4) asks.


Powers, lock sums and C/N0
==========================

The power unit takes one complex prompt per cycle and gives ``re^2 + im^2``
and ``re^2 - im^2`` exactly. Each 32-bit magnitude is split into 16-bit halves,
and its square is put together from three 16x16 products, the middle one
entering twice. Each of these is formed from two 16x8 products in one stage
and added up in the next. The low and high words of each square are added in
separate stages, and the 66-bit sum and difference take two more, so the unit
has seven stages and every stage holds at most one add of about 33 bits. The
66-bit adds of the unit, here and in the lock sums, are lnt_disc_add, which
adds 22-bit chunks in its first stage, each chunk above the lowest with and
without a carry in, and picks the chunks by carry in its second.

The noise power against the pilot prompt is scaled as ``n + ((9 n) >> 6)``,
which equals ``(73 n) >> 6`` exactly.

The four smoothed sums of a channel (Nbar, Pbar, Ibar, Jbar) are 66-bit
values in one 264-bit word of a 24-word lnt_ram_1r1w. A record reads the word
on offset 10, runs the four sums one per cycle through a chain of subtract,
arithmetic shift by SH and add, and writes the word back on offset 23. The
operands of the subtract and of the add are selected and registered a cycle
before each of them, so that the 66-bit adds start from registers. A record
with first = 1 feeds zero as the old sum and skips the shift, so the chain
loads the new value. Records of one channel are taken one at a time (see
`Start and front end`_), so a read never meets a pending write of the same
channel.

C/N0 is formed as a difference of two levels, so no division is needed and
its range is not limited.

::

   C/N0 = L(Pbar - Nbar) - L(Nbar) + 30 dB - 10 log10(N) + CN0_SCALE / 256

``L(x) = 10 log10(x)`` comes from the leading-one position e and the next 16
bits f, as ``e x 10 log10(2) + T(f)``. T is a 32-segment table of
``10 log10(1 + f)`` with linear interpolation, whose error is below 10^-3 dB.
10 log10(N) comes from a table over N. The sum is kept in 2^-16 dB, rounded to
1/256 dB and saturated. The record gets 0 when Pbar is not above Nbar, and
0xFFFF when Nbar is 0 and Pbar is above it.

The metrics are the ratios Ibar / Pbar and Jbar / (Pbar - Nbar) from the
CORDIC, rounded to the nearest 1/32768 and saturated to -32768 and 32767. The
excess Pbar - Nbar is the one that C/N0 takes its level from, and it is cut to
0 when it is negative, so the CORDIC gives a ratio of 0.

We divide Jbar by the signal power of the PLL prompt rather than by the B1I
power, because a ratio of two B1I terms hides a loss of B1I power. Take a
35 dB drop at 60 dB-Hz and 1 ms, where the B1I prompt has about 1,000 times
more signal than noise power. A ratio Jbar / Kbar of the smoothed B1I terms
falls only as the noise fills Kbar, and with SH = 2 it stays above 0.6 until
0.75^k is below about 0.0015, which is 23 integrations. It then tends to 0.24,
the signal share of the B1I prompt at 25 dB-Hz. The pilot does not fade with
B1I, so Jbar / (Pbar - Nbar) falls by a quarter per integration with SH = 2
and is below 0.6 after 3. In mode 5 a locked channel reads about 1.17 when B1I
is as strong as B1C, which the CORDIC saturates to 32767.


Number formats
==============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Format
   * - e_pll, e_fll, e_fll_long, e_sc_coherent, e_sc_noncoherent
     - Signed 32 bits, 2^-32 cycle
   * - dll
     - Signed 32 bits, 2^31 stands for 1, saturated at 2^31 - 1
   * - cn0
     - Unsigned 16 bits, 1/256 dB-Hz
   * - pll_metric, sc_metric
     - Signed 16 bits, 1/32768
   * - Smoothed sums
     - Signed 66 bits, exact
   * - Levels inside the C/N0 path
     - 2^-16 dB


Registers
=========

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 12 48

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x05000
     - DISC_CN0_SCALE
     - RW
     - 0
     - ``[15:0]`` signed offset in 1/256 dB added to each C/N0
   * - 0x05004
     - DISC_LOCK_FILTER
     - RW
     - 0x00000004
     - ``[3:0]`` SHIFT, 1 to 10. Other values are refused with SLVERR.

Both values are taken at a record's start and used for that whole record, so a
write never splits a record's four sums between two shifts.


Throughput and accuracy
=======================

A record starts every 16 cycles when records wait, well inside the budget of
about 40 cycles per record. When all 24 channels close an integration together,
the 24 records leave within about 440 cycles of the first being offered. An
isolated record waits up to 15 cycles for phase 0 and is then offered 100
cycles after its start.

Over 7,225 random records, including zero vectors, vectors on an axis, full
scale sums, 64-bit FLL extremes and random backpressure, the errors against
double-precision arithmetic were as follows. The smoothed sums matched an exact
integer model in every record.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Output
     - Largest error
     - Allowed
   * - e_pll, e_fll, e_sc_coherent
     - 3.0 x 10^-7 cycle
     - 1.5 x 10^-5 cycle
   * - e_sc_noncoherent
     - 6.0 x 10^-7 cycle
     - 1.5 x 10^-5 cycle
   * - dll
     - 1.9 x 10^-6
     - 3.1 x 10^-5
   * - pll_metric, sc_metric
     - 0.5 unit (rounding)
     - \-
   * - cn0
     - 0.0024 dB
     - 0.05 dB

The FLL unit testbench (dv/unit/fll) checks e_fll_long in 3,000 records
against a double-precision model of the specification, including restarts,
records of an old generation, gaps, two-epoch records and prompt changes. The
largest error there was 1.5 x 10^-7 cycle.
