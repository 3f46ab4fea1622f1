======================
lnt_chan_seq sequencer
======================

lnt_chan_seq runs the tracking state machine of every channel. It takes one
discriminator record per integration from lnt_disc, lets the record move its
channel's dwell and loss counts, and passes it on to lnt_loop as a loop request
that says in which state the integration ran and whether the loop may commit
its update. Alongside, it finds the B1I NH phase (bit sync), checks the pilot
polarity before the PLL goes four-quadrant, and holds the sequencer registers.

A record runs through a six-stage pipeline. The first five stages work on the
record alone and on per-channel histories that only this pipeline writes. The
sixth is the update stage, where the channel's state machine reads its state,
decides and writes back in the same cycle. Run changes reported by the NCO and
host commands act on the same state in that cycle, after the record. The fields
the loop takes unchanged (errors, words, tags) do not travel through the
pipeline. They wait in a four-entry queue and meet the decision at the output.


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Port
     - Type
     - Use
   * - clk_core, rst_core_n
     - input
     - Core clock and synchronous reset
   * - disc
     - lnt_disc_if.sink
     - Discriminator records from lnt_disc
   * - loop_req
     - lnt_loop_req_if.source
     - One loop request per record, in record order
   * - seqctl
     - lnt_seqctl_if.source
     - single_epoch (HANDOFF or PULL_IN) and pilot_confirmed per channel
   * - chanctl
     - lnt_chanctl_if.seq
     - Run status, START_LATE and generation from lnt_nco, stop pulses to it
   * - chstat
     - lnt_chstat_if.source
     - State, mode, lock flags and latest C/N0 per channel, for lnt_meas
   * - phase_wr
     - lnt_phase_wr_if.source
     - DUMP_NH_PHASE writes of bit sync
   * - phase
     - lnt_phase_if.sink
     - Phase register values and DUMP_NH_CODE
   * - cfg
     - lnt_cfg_if.sink
     - CH_MODE.MODE of every channel
   * - reg_bus
     - lnt_reg_if.slave
     - The sequencer register window at 0x07000
   * - events
     - lnt_event_if.chan_seq
     - chan_event, one cycle for every enabled event


Files
=====

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - lnt_chan_seq.sv
     - Queues, output assembly, the seqctl and chstat levels
   * - lnt_chan_seq_pipe.sv
     - Record pipeline, bit sync and pilot polarity with their histories
   * - lnt_chan_seq_ctrl.sv
     - State machines, counts, run changes and commands
   * - lnt_chan_seq_regs.sv
     - Register window, event bits, SEQ_EVENT_SUMMARY and chan_event
   * - lnt_chan_seq_pkg.sv
     - Types shared by the four
   * - chk/lnt_chan_seq_chk.sv
     - Assertions, bound by chk/lnt_bind_chan_seq.sv


Record pipeline
===============

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Lock flags against the thresholds. Reads the channel's history and
       writes the record in as the new previous record. Pilot sum and epoch
       count of the open window. Epoch tag times 52,429 for the tag modulo 20.
   * - 2
     - Eight 17 x 17 partial products of Re(P_E) Re(P_E-1) and
       Im(P_E) Im(P_E-1). Residue E mod 20.
   * - 3
     - Sum of the partial products (66 bits) and its sign, the transition bit.
       Expected transitions of the 20 offsets, rotated by the residue.
   * - 4
     - Reads the channel's 20 scores and pair count and adds the matches.
   * - 5
     - Best offset and runner-up by a five-level merge tree.
   * - 6
     - Update stage.

We never stall the pipeline. A record is taken only while the payload queue has
room, and every record inside the unit holds a queue entry, so the decision
queue can not overflow either. Up to four records are inside at a time, so the
unit adds a few cycles per record, well below the 40 cycles lnt_disc spends on
one.

The histories are read early and written late. This is safe because a
channel's next record arrives only after its previous one has left the unit,
which the checker asserts. The previous-record history is written in stage 1
for every record, stale ones included. A stale record can only be followed by
the first record of a new run, and a record starts a fresh history when its
first flag is set or its generation differs from the stored one.


States
======

The states with logic are IDLE, HANDOFF, PULL_IN, PLL_LOCK and REACQ. In the
update stage a record acts on its channel only when its generation is the
channel's present one (chanctl.gen), the channel is not in manual operation and
the state is a tracking state (PULL_IN or later). Such a record adds its
epochs to the counts:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Count
     - Rule
   * - dwell
     - Epochs in the present state, 17 bits, saturating
   * - held
     - Epochs PLL_LOCKED has held, cleared when it is false
   * - code_miss
     - Epochs CODE_LOCKED has been false, cleared when it is true
   * - pll_miss
     - Epochs PLL_LOCKED has been false, cleared when it is true

The transitions follow the state table of the specification. PULL_IN ends once
dwell reaches SEQ_DWELL_PULLIN, in PLL_LOCK when that record is CODE_LOCKED and
in REACQ with CODE_LOSS otherwise. In PLL_LOCK the lock is declared when held
reaches SEQ_DWELL_PLL, and if dwell reaches SEQ_DWELL_PLL + SEQ_LOSS_COUNT
first, the channel goes to REACQ with CARRIER_LOSS. From PLL_LOCK on, code_miss
reaching SEQ_LOSS_COUNT gives REACQ with CODE_LOSS, and after the declaration
pll_miss reaching it gives REACQ with CARRIER_LOSS. When both hit on the same
record, both event bits are set.

For example, with the reset values and one-epoch integrations, a channel
started with a good signal shows state PULL_IN in the loop requests of its
first 120 records and PLL_LOCK from record 121 on. If its C/N0 then drops below
SEQ_CODE_LOCK_THR, the 20th low record takes it to REACQ. That record still
shows PLL_LOCK but has commit 0, and the channel is stopped one cycle later.

Going to REACQ pulses chanctl.stop and sets REQ_PENDING. There is no
acquisition engine yet, so the request stays pending until a start, an ACQUIRE
or a STOP. Entering REACQ, IDLE or HANDOFF clears the counts, the lock
declaration, the lock flags, C/N0, NH_VALID, SEC_VALID and PILOT_CONFIRMED.

Run changes and commands
------------------------

A start is run going to 1 from 0 or 2. It takes the mode from CH_MODE.MODE and
puts the channel in HANDOFF, and HANDOFF moves to PULL_IN as soon as run reads
2. In manual operation a start takes the mode but leaves the state alone, so a
host can run a channel on its own words without the single-epoch limit of
PULL_IN. Run going to 0 from HANDOFF or a tracking state is a stop the
sequencer did not make, and the channel goes to IDLE, with START_LATE when it
came from 1 and NCO_STATUS.START_LATE is set. The sequencer's own stops find the
channel in REACQ or IDLE already.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Effect
   * - ACQUIRE
     - Stop pulse if the channel runs or starts, REACQ with REQ_PENDING, mode
       from CH_MODE.MODE. Refused when the mode is 0.
   * - STOP
     - Stop pulse if the channel runs or starts, IDLE, REQ_PENDING cleared.
   * - MANUAL
     - Sets MANUAL. Records keep their flags and C/N0 but no longer act.
   * - AUTO
     - Clears MANUAL and the four counts.

Host commands are obeyed in manual operation too. A command and a run change
in the same cycle both apply, the command last.

Loop requests
-------------

The request carries the state before the record acted, so the loop picks the
profile of the state in which the integration ran. Commit is 1 only for a
record that acts and does not take its channel out of tracking. sc_closed is 1
in joint mode in SC_ENABLE, AMBIGUITY and COHERENT, with e_sc the coherent
error in COHERENT and the non-coherent one otherwise. None of these states is
reached yet, so sc_closed and e_sc are 0 in practice.


Bit sync
========

Bit sync runs in modes 1, 2 and 5 on records that act, have PLL_LOCKED set and
form a pair with the channel's previous record. A pair is two one-epoch
integrations of one run with consecutive epoch tags. The record's epoch tag
counts the epoch after its last one, so its epoch E is the tag minus one. As an
example, a record tagged 1,111 covers epoch 1,110, whose residue is 10, and
offset 7 then expects the transition ``NH[17] xor NH[16]``.

The transition bit is the sign of ``Re(P_E) Re(P_E-1) + Im(P_E) Im(P_E-1)``,
exact over 66 bits. Each counted pair adds one to the score of every offset
whose expected transition matches, except the offset for which
``(E + o) mod 20`` is 0. The hundredth counted pair closes the window. The
best offset, the lowest one on a tie, is written to DUMP_NH_PHASE with VALID
when its score is at least 90 and the runner-up is at least 10 below it. The
BIT_SYNC event is set in the same cycle as the write. Either way the scores
restart.

Records that are not counted leave the scores alone. The scores restart at a
new run and whenever the NH phase is valid, in force (the record's wipe) or
pending (the register), so a host that clears DUMP_NH_PHASE starts a fresh
search.


Pilot polarity
==============

The pilot check runs in modes 2 to 5 on records that act in PLL_LOCK or later,
have PLL_LOCKED set, were wiped with a valid secondary phase and whose
DUMP_SEC_PHASE still reads VALID, while the polarity is not confirmed. It sums
``Re(P_C)`` over such records until they cover 10 epochs, and a record that
fails any condition starts the sum again. A sum of zero or more confirms the
polarity at once. A negative sum sets step_b1c in that record's loop request
and confirms with the channel's next record, whose closing dump applied the
step. PILOT is set at the confirmation.

The confirmation is cleared by any record whose secondary phase is not in force
or whose DUMP_SEC_PHASE reads invalid, and by every start, stop and entry to
REACQ. Because the register is read at the update stage, a write that
invalidates the phase shortly after a dump can clear the confirmation with the
record of that dump, one integration before the phase leaves force.


Registers
=========

The window decodes offsets 0x000 to 0x024, 0x040 and the 24 channel blocks at
0x100 + 0x10 c. Everything else in 0x07000 to 0x07FFF answers SLVERR. Writes of
0 to a dwell, a count or RETRY_LIMIT.ACQ are refused, as are CMD values other
than 1 to 4 and ACQUIRE on a channel whose mode is 0. SC_RETRIES and ACQ_TRIES
read 0, because no subcarrier retry or search is made yet.

An event sets its bit in SEQ_CH_EVENT in the cycle after the update stage, and
a set in the cycle of a W1C clear wins. Every occurrence of an event whose
enable is 1 raises chan_event for one cycle, even when its bit is already set,
so the host does not lose an event that repeats while CHAN_EVENT is being
cleared. Enabling a bit that is already set changes SEQ_EVENT_SUMMARY but does
not raise chan_event.


Limitations
===========

* SC_ENABLE, AMBIGUITY, COHERENT and FALLBACK exist only as encodings and
  registers. Joint mode stays in PLL_LOCK after the lock is declared, so its
  subcarrier branch never closes and the combined delay is never valid.
* REACQ keeps its request pending, since no acquisition engine takes it. The
  Doppler the search would start from is not kept either.
* A host STOP written to NCO_START on a channel that is already stopped does not
  reach the sequencer, so it does not cancel a pending request. The STOP
  command does.
* A handoff from the acquisition engine will clear both phase registers. A host
  start does not, because the host may have written the phases for it.
* The pilot sum uses the 32 bits of Re(P_C) that lnt_disc delivers. A pilot
  prompt above 2^31 in magnitude wraps, which needs a signal far above any
  real one.
