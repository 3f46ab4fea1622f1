=====================
lnt_loop loop filters
=====================

lnt_loop turns every loop request of the channel sequencer into one NCO update
for its channel. It runs the FLL-aided third-order PLL, the carrier-aided DLL,
the subcarrier branch and the pull-in code correction of the specification in
exact integer arithmetic, forms the words of the channel's mode and writes
them to the channel's shadow, followed by a commit with the request's epoch
tag.

All arithmetic is microcode on one pipelined multiply-accumulate datapath.
Every step computes ``dst = x + shift(a * b) + round`` on a register file of
sixteen 64-bit entries, where a and b are 32-bit operands, x is a 64-bit
addend and round is a constant added to the low half. A request's filter state
is a row of a RAM. We read the row when the request is taken, load it into the
register file, run the 35 steps and write the row back. Requests are handled
one at a time, 51 to 54 cycles each, so the 24 requests of a common dump take
about 1,300 cycles against a budget of 10,000. The shadow writes of one update
go out while the next request computes.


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
   * - req
     - lnt_loop_req_if.sink
     - Loop requests from lnt_chan_seq
   * - shadow
     - lnt_shadow_if.source
     - Field writes and commits to the NCO shadows, and ``f_tick``
       (LOOP_F_TICK) for the slew limit
   * - start
     - lnt_start_if.loop
     - Channel starts, acknowledged with ``loop_ack``
   * - chanctl
     - lnt_chanctl_if.loop
     - Generation of each channel as NCO_STATUS shows it
   * - cfg
     - lnt_cfg_if.sink
     - Spacings and profile numbers of a starting channel
   * - reg_bus
     - lnt_reg_if.slave
     - The loop filter window at 0x06000
   * - events
     - lnt_event_if.loop
     - ``stale_drop_loop``


Operation
=========

Requests
--------

The sequencer takes a request in IDLE, when no start is waiting, and reads
the channel's row in the same cycle. In the same cycle we compare the
request's generation with the channel's generation in the NCO
(``chanctl.gen``) and keep the result. In LOAD the row is checked. A request
is stale when its channel was never started, when its generation differs from
the row's, or when it differed from the NCO's at the take. A stale request is
dropped and counted on ``stale_drop_loop`` two cycles after it was taken,
whether or not the sequencer marked it for commit.

The NCO compare is what catches a request of the old run that arrives after
a GO or STOP but before the start has rewritten the row. The sequencer has
already cleared ``commit`` for such a request, and without the compare it
would be dropped silently. A request that was committed when it left the
sequencer and went stale later is counted here if we take it after the
generation changed, and otherwise by the NCO when its commit arrives, so
every update of an old run is counted once. The record with which the
sequencer leaves tracking never reaches us, because the sequencer sends no
request for it, so an ordinary loss of lock counts nothing here even when we
are busy with other channels at the stop.

A current request with ``commit`` clear is dropped without a count, and
neither the row nor the shadow is touched. The filters therefore hold their
state through manual operation, and the pull-in count does not advance.

A current request with ``commit`` set loads v, a, u, z and the pull-in sum
into the register file and snapshots what the update needs: the coefficients
and FLL_LONG of the request's profile (FREQ for a request with ``freq_pull``
set in PULL_IN, PULLIN for the other requests of PULL_IN, COHERENT in
COHERENT, LOCK otherwise), LOG2 of the PULLIN profile, LOOP_F_SC, LOOP_F_TICK,
F_k and F_k1 of the controlled carrier, the products 20000 N_k and 40000 N_k1,
N^2 and Gc. A register write during an update therefore applies from the next
update. The request carries both FLL errors, and the operand select hands the
microcode e_fll_long in place of e_fll when the profile's FLL_LONG is 1, so
e_f in the step tables below stands for whichever the profile takes. When the subcarrier branch is open
(``sc_closed`` clear, or a mode other than 5), e_s and z are loaded as zero,
which makes both the new z and sc zero without extra steps.

In RUN the microcode issues one step per cycle. A step whose condition is
false is skipped in one cycle. A step whose multiplier operand is a register
still being written waits. In DRAIN we wait for the pipeline to empty and for
the shadow writer to be free, then write the row back and hand the words to
the writer in one cycle.

.. list-table:: Sequencer states
   :header-rows: 1
   :widths: 14 86

   * - State
     - Work
   * - IDLE
     - Takes a start if one is new, otherwise a request, and reads its row
   * - LOAD
     - Generation check, register file load, operand snapshot
   * - RUN
     - Issues or skips steps 0 to 34
   * - DRAIN
     - Waits for the last result, writes the row and starts the shadow writer
   * - START
     - Writes the starting channel's row and acknowledges the start

Shadow writes
-------------

The writer sends the fields of one update in field order and ends with
SHADOW_COMMIT, so one channel's writes are never interleaved with another's.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Written when
     - Data
   * - B1C_FREQ
     - modes 2 to 5
     - the controlled word
   * - B1I_FREQ
     - modes 1, 2 and 5
     - the controlled word in mode 1, the derived B1I word in modes 2 and 5
   * - CODE_FREQ
     - always
     - the code word
   * - SLEW_RATE, SLEW_COUNT
     - the last integration of a pull-in round, if K_s is not zero
     - R and K_s
   * - STEP
     - ``req.step_b1c``
     - 1 (B1C_HALF)
   * - COMMIT
     - always
     - ``[4:0]`` mask of the fields written, ``[15:8]`` generation,
       ``[30:16]`` ``req.epoch``

R and K_s are formed in the writer from delta, the result of step 21. R is
2^26 with the sign of delta and K_s is ``(abs(delta) + 2^25) >> 26``. Since
the magnitude of delta stays below 2^32, K_s is at most 64 and its limit of
65535 is never reached. The writer computes them in its first cycle, and the slew fields come
four cycles after the hand-over at the earliest.

Starts
------

A start is taken only in IDLE, that is, after the request in flight has
written its row, and only once the shadow writer is free. It then goes ahead
of any waiting request. So a start waits at most one update (about 50
cycles), and the state RAM has one writer at a time. START writes the row and
gives ``loop_ack`` in the same cycle. The row holds:

* v with the staged word of the controlled carrier in its high half (the B1I
  word in mode 1, the B1C word in the other modes)
* zero in a, u, z, the pull-in sum, the pull-in count and the round count
* gen and mode of the start request
* the two spacings and the four profile numbers of the channel's
  configuration

A request of the old generation that arrives later is dropped as stale, and
so is one that arrives between the GO and the start, because the NCO's
generation has already moved on. We remember the acknowledged channel
and generation until ``req_valid`` falls, so a request held for the other
units is acknowledged once. ``req_code_freq`` is not used, because the code
word is formed from the carrier word and the DLL, whose state starts at zero.

Pull-in correction
------------------

The pull-in sum is kept scaled, as ``sum(D) << (32 - G)``, so that its high
half is ``sum(D) >>> G`` with no further shift. The scaled sum of at most 2^G
values of D fits in 64 bits for every G from 0 to 7. G and ROUNDS always come
from the channel's PULLIN profile, also for the requests of the
frequency-pull phase, which run on the FREQ profile's coefficients.

The row counts the integrations of the present round and the rounds done. A
request in PULL_IN adds D while fewer than ROUNDS rounds are done. The request
that brings the round's count to 2^G or more also runs step 21, and its
write-back clears the sum and the count and adds one to the rounds done, so
ROUNDS 1 gives one correction. Gc is ``(32 - S_I) * 1024`` in modes 1, 2 and 5 and
the pilot table value in modes 3 and 4, from the spacings of the start.


Datapath
========

A 32 x 32 product is built from four 17 x 17 signed partial products, so that
the same multipliers serve signed and unsigned operands. Each of them is in
turn the sum of two products of a 17-bit half of a and a 9-bit byte of b
(unsigned, but for the top byte), which keeps a multiplier stage short. A 64-bit operand is
multiplied by N or N^2 as two steps, the low half unsigned and the high half
shifted up by 32, both accumulating into the same register.

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - Stage
     - Work
     - Longest path
   * - issue
     - microcode read, operand selection, scoreboard check
     - ROM, 16-way register select
   * - 1
     - eight byte products of the halves of a and the bytes of b
     - 17 x 9 multiplier
   * - 2
     - four partial products LL, LH, HL, HH, each two byte products
     - 34-bit add
   * - 3
     - middle sum LH + HL
     - 35-bit add
   * - 4
     - low half LL + mid << 16 with its carry, high half HH + mid >>> 16
     - 33-bit add
   * - 5
     - carry into the high half, then shift, and the low half of x read
     - 32-bit increment and 64-bit shifter
   * - 6
     - low half of x + product + round, written to the register file, and
       the high half of x read
     - three-input 32-bit add
   * - 7
     - high half with the carry of stage 6, written to the register file
     - three-input 32-bit add

The shift is an arithmetic right shift by the coefficient's S, a left shift by
32 or by 32 - G, or a right shift by 14. The rounding constant is 0, 2^31 or
2^31 - 1. A step can keep the full 64-bit sum or only its high half, with the
low half zero. We keep all words in that form, so adding a word as the addend
lines up with a rounded high half.

Because the low half is written one cycle before the high half, an addend x
read by the next step is always current, and accumulation chains run at one
step per cycle. Each half of x is read one stage before its add, so the
register select stays out of the adder's cycle. The step ahead may write that
half in the same cycle, and its result is then taken in place of the register.
A multiplier operand is read at issue, so a step that needs
the result of an earlier step as a or b can issue 8 cycles after it. The
scoreboard holds a step while any stage carries a write to its operand
register.

.. list-table:: Register file
   :header-rows: 1
   :widths: 10 14 76

   * - Entry
     - Name
     - Contents
   * - 0 to 4
     - V, A, U, Z, PS
     - v, a, u, z and the scaled pull-in sum, loaded from the row
   * - 5
     - VW, DELTA
     - v_w, later delta of the pull-in correction
   * - 6
     - EHAT
     - ehat in the low half
   * - 7, 8
     - SUM3, SUM2
     - C(FLL_K2, e_f) + C(PLL_K3, ehat), C(FLL_K1, e_f) + C(PLL_K2, ehat)
   * - 9, 10
     - DLL2, SC2
     - C(DLL_K2, D), C(SC_K2, e_s)
   * - 11
     - DLL
     - F_TICK + dll
   * - 12
     - SC
     - sc
   * - 13
     - WORD
     - the controlled carrier word
   * - 14
     - B1I
     - the derived B1I word in modes 2 and 5, W_I + F_SC in mode 1
   * - 15
     - CODE
     - the code word


Microcode
=========

The table lists the 35 steps. ``hi(y)`` is a result kept as its high half,
``lo`` and ``hi`` of a register are its halves, and ``<<`` is a shift of the
product.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Step
     - Operation
     - Condition
   * - 0
     - VW = hi(V + 2^31)
     -
   * - 1
     - EHAT = e_p
     -
   * - 2
     - EHAT += F_k * (-20000 N_k)
     -
   * - 3
     - EHAT += F_k1 * (-40000 N_k1)
     -
   * - 4
     - SUM3 = C(FLL_K2, e_f)
     -
   * - 5
     - SUM2 = C(FLL_K1, e_f)
     -
   * - 6
     - DLL2 = C(DLL_K2, D)
     -
   * - 7
     - SC2 = C(SC_K2, e_s)
     -
   * - 8
     - EHAT += hi(VW) * (20000 N_k + 40000 N_k1)
     -
   * - 9, 10
     - V += lo(A), V += hi(A) << 32
     -
   * - 11
     - PS += D << (32 - G)
     - PULL_IN and count below 2^G
   * - 12, 13
     - U += lo(DLL2) * N, U += (hi(DLL2) * N) << 32
     -
   * - 14, 15
     - Z += lo(SC2) * N, Z += (hi(SC2) * N) << 32
     -
   * - 16
     - SUM3 += C(PLL_K3, ehat)
     -
   * - 17
     - SUM2 += C(PLL_K2, ehat)
     -
   * - 18
     - DLL = hi(U + C(DLL_K1, D) + 2^31)
     -
   * - 19
     - DLL += F_TICK << 32
     -
   * - 20
     - SC = hi(Z + C(SC_K1, e_s) + 2^31)
     -
   * - 21
     - DELTA = (hi(PS) * Gc) >>> 14
     - last integration of a pull-in round
   * - 22, 23
     - A += lo(SUM3) * N^2, A += (hi(SUM3) * N^2) << 32
     -
   * - 24, 25
     - V += lo(SUM3) * N^2, V += (hi(SUM3) * N^2) << 32
     -
   * - 26, 27
     - V += lo(SUM2) * N, V += (hi(SUM2) * N) << 32
     -
   * - 28
     - WORD = hi(V + C(PLL_K1, ehat) + 2^31)
     -
   * - 29
     - B1I = WORD - F_SC
     - modes 2 and 5
   * - 30
     - B1I += SC
     - modes 2 and 5
   * - 31
     - B1I = WORD + F_SC
     - mode 1
   * - 32
     - CODE = DLL + hi(hi(WORD) * Q770 + 2^31)
     - modes 2 to 5
   * - 33
     - B1I = hi(B1I + hi(WORD) * (-Q110) + 2^31 - 1)
     - modes 2 and 5
   * - 34
     - CODE = DLL + hi(hi(B1I) * Q763 + 2^31)
     - mode 1

ehat is only needed modulo 2^32, so steps 1 to 8 keep just the low half
right. V collects the old a (steps 9 and 10) and N^2 times SUM3 (steps 24 and
25), which together are the new a, so v needs no add of two registers. Step 33
subtracts q110 by rounding the negated product with 2^31 - 1, which gives
exactly ``-q110(W)``, ties included. Q110, Q770 and Q763 are the constants of
the mode table.


State RAM
=========

The row is 363 bits. The RAM has 32 rows, one per channel code, so that no
read address can pass its end. Rows 24 to 31 are never written.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Field
     - Bits
     - Contents
   * - v, a, u, z
     - 4 x 64
     - Filter states in 2^-32 word
   * - pullin_sum
     - 64
     - sum(D) << (32 - G)
   * - pullin_count
     - 8
     - Integrations summed in the present round, below 128
   * - pullin_round
     - 2
     - Pull-in rounds done, at most 3
   * - gen
     - 8
     - Generation of the last start
   * - mode
     - 3
     - Mode of the last start
   * - spacing_b1i, spacing_b1c
     - 5 + 5
     - E-L spacings of the last start
   * - profile_pullin, profile_lock, profile_coherent, profile_freq
     - 4 x 3
     - Profile numbers of the last start

A flop per channel marks a row written by a start, since the RAM is not
reset. A request for an unmarked channel is stale.


Registers
=========

The window follows "Loop filter registers" of the specification. Profile p
has its nine coefficients at 0x06000 + 0x40 p + 4 i in the order PLL_K1,
PLL_K2, PLL_K3, FLL_K1, FLL_K2, DLL_K1, DLL_K2, SC_K1, SC_K2, and
PROF_PULLIN_AVG at offset 0x24. Bits 7 and 6 of a coefficient read as zero.
Every other offset of the window answers SLVERR, and so does a write without
all four strobes or a write of PROF_PULLIN_AVG with ROUNDS 0. Coefficients are
taken as written, since a single coefficient cannot be checked against the
bandwidth ranges of the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Register
     - Reset
     - Held as
   * - PROF_*_K*
     - 0
     - 24-bit mantissa and 6-bit shift, flops
   * - PROF_PULLIN_AVG
     - 0x00001004
     - LOG2, FLL_LONG and ROUNDS, 6 bits, flops
   * - LOOP_F_SC
     - 0x5BA92A30
     - flops
   * - LOOP_F_TICK
     - 0x0D182A99
     - flops, also driven on ``shadow.f_tick``


Cycles per request
==================

The request is taken in cycle 0 and loaded in cycle 1, and step 0 issues in
cycle 2. The scoreboard holds steps 12 and 22 for their operands, then step 32
in modes 2 to 5 or step 34 in mode 1. The row is written when the last step has left the pipeline,
and the next request can be taken one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Modes
     - Write-back cycle
     - Cycles per request
   * - 3, 4
     - 50
     - 51
   * - 2, 5
     - 51
     - 52
   * - 1
     - 53
     - 54

The shadow writer takes one cycle per field position, seven in all with a
ready port, and overlaps the next request. A stale or uncommitted request
takes 2 cycles.


Timing
======

Every stage of the datapath holds one multiplier, one adder of at most 35
bits with a carry-save level in front, or the carry increment and the
shifter. The longer paths outside the datapath are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Path
     - Logic
   * - issue
     - The microcode case on the program counter, the 16-way operand select,
       the 9-way coefficient select and the scoreboard compare of the operand
       register against seven stage destinations
   * - LOAD
     - The RAM read data through the 8-bit generation compare to the load
       enable of the register file, and the profile numbers through the
       8-way profile select into the snapshot. The compare with the NCO's
       generation is registered at the take, so it adds only an OR here.
   * - writer
     - A 35-bit add that forms abs(delta) + 2^25 with the sign as carry-in


Checker
=======

``lnt_loop_chk`` is bound to the unit. It keeps its own generation model from
the start acknowledgements and its own copy of the datapath's destinations.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Checks
   * - Requests and shadow port
     - known handshakes, a shadow write held until taken, fields and commit
       of one channel and generation together, each field once, a commit
       mask that names exactly the fields written, CODE_FREQ in every commit
   * - Commits
     - one commit for each current request with commit set, in order, with
       its channel, generation and epoch tag
   * - Stale requests
     - counted two cycles after they are taken, and nothing else counted. A
       request is current only when its generation matches both the model
       and ``chanctl.gen``. A cover marks an uncommitted request of a run
       that the NCO has already left, taken before the row was rewritten
   * - Starts
     - one acknowledge per request, while it is held, together with the
       row write of that channel with its generation, mode, staged word and
       cleared integrators, and with no request of the channel inside the
       unit. Every later row write-back and shadow write of the channel
       carries the new generation, so nothing of the old run reaches it
   * - Registers
     - no profile holds ROUNDS 0
   * - State RAM
     - no write to a row read in the same cycle, no write to a row held by
       an update other than its own write-back, no update from an unwritten
       row
   * - Datapath
     - loads and write-backs on an empty pipeline, no multiplier operand
       read while a write to it is in flight
