======================
lnt_chan_seq sequencer
======================

lnt_chan_seq runs the tracking state machine of every channel. It takes one
discriminator record per integration from lnt_disc, lets the record move its
channel's dwell, lock and loss counts, and passes it on to lnt_loop as a loop
request that says in which state the integration ran and whether the loop may
commit its update. Alongside, it finds the B1I NH phase (bit sync), checks the
pilot polarity before the PLL goes four-quadrant, resolves the subcarrier
ambiguity of joint mode, asks lnt_acq to search for a lost channel, hands a
detected signal off to lnt_nco, and holds the sequencer registers.

A record runs through a six-stage pipeline. The first five stages work on the
record alone and on per-channel histories that only this pipeline writes. The
sixth is the update stage, where the channel's state machine reads its state,
decides and writes back in the same cycle. Its channel number arrives decoded
to one bit per channel, formed in stage 5, so the selects of the channel's
state and histories start from a register. Run changes reported by the NCO and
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
     - Discriminator records from lnt_disc, and to it the busy channels
       (seq_busy)
   * - loop_req
     - lnt_loop_req_if.source
     - One loop request per record, in record order, none for a record that
       stops its channel
   * - seqctl
     - lnt_seqctl_if.source
     - single_epoch (HANDOFF or PULL_IN) and pilot_confirmed per channel
   * - chanctl
     - lnt_chanctl_if.seq
     - Run status, START_LATE, generation and host STOP pulses from lnt_nco,
       stop pulses to it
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
   * - search
     - lnt_search_if.seq
     - Requests to lnt_acq (pending, from_loss, d_last, cancel) and results
   * - handoff
     - lnt_handoff_if.seq
     - Handoff starts to lnt_nco, and the sample index the handoff starts from
   * - loop_params
     - lnt_shadow_if.params
     - LOOP_F_SC and LOOP_F_TICK for d_last and the handoff words
   * - start
     - lnt_start_if.seq
     - Entry length checks (b1i_ok, pilot_ok) for ACQUIRE


Files
=====

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - lnt_chan_seq.sv
     - Queues, output assembly, phase writes, the seqctl and chstat levels
   * - lnt_chan_seq_pipe.sv
     - Record pipeline, bit sync, pilot polarity and the ambiguity window
       with their histories
   * - lnt_chan_seq_ctrl.sv
     - State machines, counts, requests, run changes and commands
   * - lnt_chan_seq_launch.sv
     - Detections waiting for a handoff, phase clears and the start offer
   * - lnt_chan_seq_handoff.sv
     - Start context of a handoff, one at a time
   * - lnt_chan_seq_regs.sv
     - Register window, event bits, SEQ_EVENT_SUMMARY and chan_event
   * - lnt_chan_seq_pkg.sv
     - Types shared by the submodules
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
       r N_cur of the ambiguity window. The Doppler a search would start from.
   * - 2
     - Eight 17 x 17 partial products of Re(P_E) Re(P_E-1) and
       Im(P_E) Im(P_E-1). Residue E mod 20. Ambiguity sum (49 bits) and
       epochs.
   * - 3
     - Sum of the partial products (66 bits) and its sign, the transition bit.
       Expected transitions of the 20 offsets, rotated by the residue.
       Ambiguity sum against plus and minus epochs times 2^30.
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
which the checker asserts. A channel is busy from its record's take until
the record's loop request leaves (or the record is withdrawn), and
``disc.seq_busy`` carries one flag per channel to lnt_disc, which starts no
record of a busy channel. The flag is set on the take and cleared on the
leave, so when the dump queue holds several integrations of one channel, they
pass one at a time. The previous-record history is written in stage 1
for every record, stale ones included. A stale record can only be followed by
the first record of a new run, and a record starts a fresh history when its
first flag is set or its generation differs from the stored one.


States
======

In the update stage a record acts on its channel only when its generation is
the channel's present one (chanctl.gen), the channel is not in manual operation
and the state is a tracking state (PULL_IN to FALLBACK). Such a record adds its
epochs to the counts:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Count
     - Rule
   * - dwell
     - Epochs in the present state, 17 bits, saturating
   * - held
     - Epochs PLL_LOCKED has held in this state, cleared when it is false
   * - sc_held
     - Epochs SC_LOCKED has held in this state, cleared when it is false
   * - code_miss
     - Epochs CODE_LOCKED has been false, cleared when it is true
   * - pll_miss
     - Epochs PLL_LOCKED has been false, cleared when it is true
   * - sc_miss
     - Epochs SC_LOCKED has been false, cleared when it is true

The transitions follow the state table of the specification. We evaluate all
of them from the counts after the record and take one, in this order:

1. A loss from PLL_LOCK on: REACQ. code_miss reaching SEQ_LOSS_COUNT gives
   CODE_LOSS, and once the lock is declared pll_miss reaching it gives
   CARRIER_LOSS. PLL_LOCK without a declaration within SEQ_DWELL_PLL +
   SEQ_LOSS_COUNT epochs is a CARRIER_LOSS too. Both bits are set when both
   hit on the same record.
2. The end of PULL_IN, once dwell reaches SEQ_DWELL_PULLIN: PLL_LOCK when that
   record is CODE_LOCKED, and REACQ with CODE_LOSS otherwise.
3. A subcarrier fallback: SC_ENABLE without AMBIGUITY within SEQ_DWELL_SC +
   SEQ_LOSS_COUNT epochs, or sc_miss reaching SEQ_LOSS_COUNT in AMBIGUITY or
   COHERENT. SC_LOSS is set only when the channel leaves COHERENT.
4. A step forward: the declaration (held reaching SEQ_DWELL_PLL) moves a
   joint-mode channel to SC_ENABLE, sc_held reaching SEQ_DWELL_SC moves on to
   AMBIGUITY, a passing window moves on to COHERENT, and FALLBACK returns to
   SC_ENABLE after SEQ_FALLBACK_DWELL epochs while SC_RETRIES is below
   RETRY_LIMIT.SC (the retry is counted then).

A new state restarts dwell, held and sc_held. The miss counts and the
declaration run on through the subcarrier states, so a loss is not hidden by a
state change. Modes other than 5 stay in PLL_LOCK after the declaration.

For example, with the reset values and one-epoch integrations, a channel
started with a good signal shows state PULL_IN in the loop requests of its
first 120 records and PLL_LOCK from record 121 on. If its C/N0 then drops below
SEQ_CODE_LOCK_THR, the 20th low record takes it to REACQ, and the channel is
stopped one cycle later. That record sends no loop request. Its update would
not be committed anyway, and lnt_loop may reach it only after the stop has
moved the generation on, where it would count as a stale drop. It still
leaves the queues in its turn, so the records behind it keep their order.

PULL_IN starts with the frequency-pull phase. A record whose integration began
while dwell was below SEQ_DWELL_FLL carries freq_pull, so the loop takes the
FREQ profile for it. Integrations in PULL_IN are one epoch long, so with
SEQ_DWELL_FLL = 50 the first 50 records of PULL_IN carry freq_pull.

Entering REACQ, IDLE or HANDOFF clears the counts, the lock declaration, the
lock flags, C/N0, NH_VALID, SEC_VALID and PILOT_CONFIRMED.

Ambiguity window
----------------

The window is a per-channel history of the pipeline, like the pilot sum. Stage
1 forms ``r * N_cur`` from the record's in_force.delay_resid, stage 2 adds it
and the epochs to the stored window, and stage 3 compares the sum with plus and
minus ``epochs * 2^30`` (a quarter of T_s per epoch). At the update stage a
record that acts in AMBIGUITY stores the window while it covers fewer than
SEQ_AMBIG_EPOCHS epochs, and otherwise closes it, passing or not. Every other
record clears it, so a window always starts inside AMBIGUITY.

The sum is 49 bits wide, enough for 65,554 epochs of a residual of 2^31.

Reacquisition and handoff
-------------------------

A channel in REACQ has one of three things in hand: a request waiting for the
queue (REQ_PENDING), a search running, or a detection waiting for its handoff.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Effect
   * - Loss of lock
     - REACQ with a request from the loss. d_last is next_b1c_freq of the
       record (modes 2 to 5), or next_b1i_freq + LOOP_F_SC (mode 1).
   * - search.take
     - The search runs. REQ_PENDING clears.
   * - Result, detected 0
     - ACQ_TRIES counts the attempt. The request is pending again, or the
       channel goes to IDLE with ACQ_FAIL once ACQ_TRIES reaches
       RETRY_LIMIT.ACQ.
   * - Result, detected 1
     - The result is written to the detection RAM and the channel waits for
       its handoff.
   * - Start taken
     - HANDOFF, then PULL_IN once run reads 2, as after a host start.
   * - Start refused
     - IDLE with ACQ_FAIL.

search.pending is REQ_PENDING outside manual operation, held low in the cycle
of a cancel so that the engine never sees a withdrawal and the next request of
a channel together. A cancel is pulsed when a start, a host STOP, clearing
CTRL.TRACK_EN, the STOP or ACQUIRE command or MANUAL meets a pending or
running request. A result for a request that is no longer
running (it was cancelled) is ignored.

lnt_chan_seq_launch takes the waiting channels in round-robin order, one at a
time, and only while CTRL.TRACK_EN is 1. It reads the detection from the RAM,
computes the start with lnt_chan_seq_handoff (about 200 cycles), writes
DUMP_NH_PHASE and then DUMP_SEC_PHASE with VALID clear (each waits for a cycle
without a bit sync write) and offers the start on the handoff port. The RAM
is written one cycle after the control accepts a result, and a channel picked
in that cycle takes its detection from the write register instead. If
TRACK_EN drops meanwhile, the control withdraws the detection, as it
withdraws every request then, and the launch unit drops it. The offer is held
until lnt_nco takes it.

A channel in manual operation is not picked. Its detection stays in the RAM
with the channel in REACQ and is handed off once AUTO is written, while a
launch that was already picked before MANUAL runs on to its offer, and the
channel then waits in HANDOFF until AUTO.

A command or a host start withdraws a waiting detection. Before the offer, the
launch unit drops it. Once the start is offered it can no longer be taken
back, so when the NCO takes a start whose channel is now IDLE or REACQ, the
control marks the channel and stops it as soon as run shows the start, without
a state change.

Run changes and commands
------------------------

A start is run going to 1 from 0 or 2. It takes the mode from CH_MODE.MODE,
withdraws any request, clears ACQ_TRIES and SC_RETRIES, and puts the channel
in HANDOFF, and HANDOFF moves to PULL_IN as soon as run reads 2. In manual
operation a start takes the mode but leaves the state alone, so a host can run
a channel on its own words without the single-epoch limit of PULL_IN. Run
going to 0 from HANDOFF or a tracking state is a stop the sequencer did not
make, and the channel goes to IDLE, with START_LATE when it came from 1 and
NCO_STATUS.START_LATE is set. The sequencer's own stops find the channel in
REACQ or IDLE already.

A host STOP written to NCO_START reaches us as ``chanctl.host_stop``, in the
cycle in which run shows the stop, also for a channel that is already
stopped. It acts as the STOP command without the stop pulse: the state
becomes IDLE, a pending or running request is cancelled and a waiting
detection is withdrawn. Clearing CTRL.TRACK_EN does the same for every
channel at once, in the cycle after the register changes, while lnt_nco
stops the running and starting ones. It acts ahead of the other events of the cycle, so a
start that the NCO took after the stop (a GO or an offered handoff in the
same cycle) still puts the channel in HANDOFF. On a stopped IDLE channel with
nothing pending it changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Effect
   * - ACQUIRE
     - Stop pulse if the channel runs or starts, REACQ with a new request
       (from_loss 0), mode from CH_MODE.MODE, ACQ_TRIES cleared.
   * - STOP
     - Stop pulse if the channel runs or starts, IDLE, request withdrawn.
   * - MANUAL
     - Sets MANUAL. Records keep their flags and C/N0 but no longer act. A
       running search is cancelled and its request waits until AUTO.
   * - AUTO
     - Clears MANUAL and the counts.

Host commands are obeyed in manual operation too. A command and a run change
in the same cycle both apply, the command last.

Loop requests
-------------

The request carries the state before the record acted, so the loop picks the
profile of the state in which the integration ran. Commit is 1 only for a
record that acts and does not take its channel to REACQ. sc_closed is 1 in
joint mode in SC_ENABLE, AMBIGUITY and COHERENT, with e_sc the coherent error
in COHERENT and the non-coherent one otherwise, and e_sc is 0 whenever the
branch is open. freq_pull is described under `States`_.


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

The window decodes offsets 0x000 to 0x028, 0x040 and the 24 channel blocks at
0x100 + 0x10 c. Everything else in 0x07000 to 0x07FFF answers SLVERR. Writes of
0 to a dwell other than SEQ_DWELL_FLL, a count or RETRY_LIMIT.ACQ are refused,
as are CMD values other than 1 to 4. ACQUIRE is refused when the channel's
mode is 0, when search.step_ok is 0, or when the entry the search reads has the
wrong length (start.b1i_ok in mode 1, start.pilot_ok in modes 2 to 5).

SEQ_DWELL_FLL (0x028) has no cross-check against SEQ_DWELL_PULLIN, so the two
can be written in any order. A frequency-pull phase as long as PULL_IN or
longer simply covers all of it.

An event sets its bit in SEQ_CH_EVENT in the cycle after the update stage, and
a set in the cycle of a W1C clear wins. Every occurrence of an event whose
enable is 1 raises chan_event for one cycle, even when its bit is already set,
so the host does not lose an event that repeats while CHAN_EVENT is being
cleared. Enabling a bit that is already set changes SEQ_EVENT_SUMMARY but does
not raise chan_event.

chan_event is the OR of one flop per channel that holds whether an enabled
event was set in the previous cycle. The event set of a cycle depends on the
acquisition engine's take, which arrives late, so we register it per channel
before the 24-way OR. The pulse keeps its timing, one cycle after the update
stage.


Verification
============

The unit testbench in dv/unit/seq drives records, run changes, commands,
search traffic and handoff answers into lnt_chan_seq alone and checks the loop
requests, states, events, phase writes, requests and handoff starts. Expected
handoff starts and ambiguity verdicts come from a small C++ reference of the
specification's formulas. The cases cover each transition of the state table
(a code loss in SC_ENABLE, AMBIGUITY and COHERENT among them), the loss
checks, ambiguity windows that pass and fail (one fails only because of its
weights), a random run of windows, the retry limits, the ACQUIRE refusals,
cancels on STOP, ACQUIRE, MANUAL, a start, the NCO's host stop and clearing
TRACK_EN, the wait for TRACK_EN, a refused start, a start withdrawn during its
offer, a waiting detection kept through manual operation and one whose launch
completes after MANUAL, and the absence of a loop request for each record
that stops its channel.


Limitations
===========

* A host start does not clear the phase registers, because the host may have
  written the phases for it. A handoff does.
* The pilot sum uses the 32 bits of Re(P_C) that lnt_disc delivers. A pilot
  prompt above 2^31 in magnitude wraps, which needs a signal far above any
  real one.
* A handoff uses CH_MODE.MODE when it is computed. A host that changes the
  mode of a channel in REACQ gets a start for the new mode from a search made
  for the old one.
