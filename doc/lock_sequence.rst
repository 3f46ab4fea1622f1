=============
Lock sequence
=============

The lock sequence takes a channel from its handoff to PLL lock, and in joint
mode on to COHERENT. It is designed in the floating-point loop model
(``dv/model/lnt_lock_model.cpp``, class ``LockChannel``) and the RTL of
lnt_chan_seq and lnt_loop follows it in a later step. The first closed-loop
build ran every state for a fixed dwell and reached COHERENT within 400 epochs
in 29% of the target 4 trials. Here every state ends as soon as a test of
convergence passes, and its dwell is only an upper bound. The carrier loop
moves from the B1I prompt to the pilot prompt without a new pull-in, because
each NCO is stepped by the offset its own prompt shows. The code is corrected
from averaged E-L while the PLL settles, and AMBIGUITY decides as soon as the
code estimate is good enough for a wrong chip in under 0.1% of decisions.

This note gives the states, their tests and bounds, and the figures the model
reaches. Target 4 itself, the discriminators and the loop filters are those of
doc/interface.rst.

Sequence
========

A channel runs through the states below. Modes 2 and 5 change the PLL prompt
at the end of PULL_IN (the hand-over). Mode 5 alone goes on from PLL lock to
SC_ENABLE, AMBIGUITY and COHERENT. In the other modes the goal is PLL lock
declared, and the channel stays in PLL_LOCK.

.. list-table::
   :header-rows: 1
   :widths: 13 33 34 20

   * - State
     - Loops
     - Exit test
     - Upper bound
   * - PULL_IN, frequency pull
     - FLL on e_f (FREQ profile), DLL closed, coarse code corrections
     - FLL frequency of the window under 100 Hz in 2 consecutive windows
     - 60 epochs, then the PLL closes anyway
   * - PULL_IN
     - PLL on the pull-in prompt with the FLL on e_fl (PULLIN profile), DLL
       closed, coarse code corrections
     - Lock indicator at least 0.6 in 2 consecutive windows, the last coarse
       correction under 0.03 tick and landed, and no false lock
     - 200 epochs plus the window margin, then REACQ
   * - PLL_LOCK
     - PLL on the tracking prompt (LOCK profile). In mode 5 the DLL is open,
       the subcarrier branch is closed and the fine code estimate runs
     - Lock indicator at least 0.6 in 2 consecutive windows: PLL lock
       declared
     - 120 epochs plus the window margin, then REACQ
   * - SC_ENABLE
     - As PLL_LOCK
     - B1I prompt lock indicator at least 0.6 in 2 consecutive windows
     - 120 epochs plus the window margin, then FALLBACK
   * - AMBIGUITY
     - As PLL_LOCK
     - Standard error of the code estimate under T_s / (2 z m), with z = 3.29
       for a 0.1% wrong-chip rate and a margin m = 1.3, and a residual window
       of 6 records
     - 400 epochs plus the window margin, then FALLBACK
   * - COHERENT
     - COHERENT profile, DLL closed, coherent subcarrier discriminator
     - (tracking)
     -
   * - FALLBACK
     - Subcarrier branch open
     - SC_ENABLE is tried again at the next record
     -

The window margin is ``(passes + 1) * (W - 8)`` epochs for the present window
length W, so a weak channel, whose windows are long, keeps room for the
windows its tests need.

Tests
=====

Lock indicators
---------------

A lock indicator is formed over a window of W records from the prompt P and
the noise correlator N:

::

   m = sum(Re(P)^2 - Im(P)^2) / sum(|P|^2 - n)

where n is ``|N|^2`` for the B1I prompt and ``73/64 |N|^2`` for P_C. It reads
cos(2 phi) of the phase error without the noise bias of ``PLL_METRIC``, so one
threshold serves every C/N0. Its spread over a window is about
``sqrt(3 / W) / rho`` for a prompt SNR rho per record, so W follows the
channel's C/N0 estimate and is set for a spread of 0.08:

::

   rho = 10^((C/N0 - 30) / 10)
   W   = ceil(3 / (rho^2 * 0.08^2)),  limited to 8 .. 400 records

At 40 dB-Hz W is 8 records. At 30 dB-Hz the pilot prompt's rho is about 0.85
and W reaches the limit of 400.

A test passes on 2 consecutive windows at or above 0.6. A lock is lost after 3
consecutive windows below 0.2, which leaves hysteresis between declaring and
losing. With W = 8 at 40 dB-Hz the formula gives a spread of about 0.07, so a
locked channel, whose indicator is near 1, loses lock falsely only on three
windows in a row each some 11 spreads low.

Frequency and false lock
------------------------

The FLL's cross and dot products are summed over a window and their angle
gives the frequency to plus or minus 1 kHz. The 1 ms PLL and the one-epoch
FLL, both two-quadrant, can settle 500 Hz off, where the carrier turns half a
cycle per epoch. If the PULL_IN lock indicator passes while the window's
frequency is 250 Hz or more, the frequency pull runs again. The model's
trials count such false locks.

Code corrections
================

The code NCO always runs on the aided rate ``F_TICK + q770(W_C)``. Every
correction is made from the mean of samples

::

   y_k = g D_k + M_k

where D_k is the normalized E-L of record k, g its gain in ticks and M_k the
code moved against the aided rate up to the end of record k, by slews and by
the DLL's word. The present code error is then ``mean(y) - M``, with M
including the slews issued and not yet seen in a record. What the DLL moved
during the window is referred out this way, so it is never counted twice, and
the DLL integrator is cleared when a correction is applied.

In PULL_IN the coarse corrections use windows of 8 records. They go on until
one made after the frequency pull is under 0.03 tick, at least 2 and at most
12 of them.

From the hand-over to COHERENT, in mode 5, the DLL is held open and the fine
estimate keeps one growing window of B1I E-L and one of pilot E-L (gain
``(32 - 3 S_C) / 48`` tick). The two means are weighted by their own standard
errors, which come from the sample spread, so the weights follow the C/N0
without a table. A fine correction is applied whenever the estimate is more
than 3 standard errors from zero. Slews run at 1/1024 tick per sample
(``SLEW_RATE`` = 2^22), so half a tick takes 512 samples and a slew resolves
1/1024 tick (0.014 T_s).

Hand-over
=========

In the windows of the last PULL_IN test each prompt's squared sum is kept:

::

   S_C = sum(P_C^2),  S_I = sum(P_I^2)
   phi_C = arg(S_C) / (4 pi),  phi_I = arg(S_I) / (4 pi)

The squares remove the data, NH and secondary signs. When the test passes, the
B1C NCO is stepped by phi_C and the B1I NCO by phi_I, both at the next dump,
and the PLL moves to P_C. The record that ran before the step landed is left
out of every test and filter, and the FLL input of the record after it is
zeroed because its e_fl spans the step. Both carriers then start within a few
hundredths of a cycle, and so does the subcarrier delay
``s = frac(2 (theta_C - theta_I) - 1/2)``, because each two-quadrant phase is
off by a half cycle at most and s is taken modulo T_s. The subcarrier branch
closes at the same point, in PLL_LOCK.

AMBIGUITY
=========

The residual ``r = (c - s) - round(c - s)`` of each record (``delay_resid``)
is averaged over the records since the last slew landed, referred to the first
of them so that a wrap of r between records does not bias the mean:

::

   r_mean = r_1 + mean(w(r_k - r_1)),  w(x) = x - round(x)

When the code estimate e (ticks) has a standard error under
``1 / (28 * 3.29 * 1.3)`` tick and at least 6 residuals are in, the code is
slewed by

::

   slew = -r_mean + round(14 e + r_mean)   [T_s]

which puts c on a subcarrier chip, the one nearest to the code estimate. The
chip is right when the code error is within T_s/2 of the estimate, which
z = 3.29 makes true in 99.9% of decisions. The margin of 1.3 is there because
the decision is taken on the first record whose sample spread is under the
limit, which favours a spread that reads low. Without it the model's 200
trials gave 2 wrong chips, at 3.3 and 3.5 estimated standard errors. The
channel then enters COHERENT, where the DLL closes on the COHERENT profile.

Profiles
========

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Profile
     - PLL
     - FLL
     - DLL
     - Subcarrier
   * - FREQ
     - open
     - 20 Hz, e_f, first order
     - 5 Hz
     - open
   * - PULLIN
     - 40 Hz, second order
     - 20 Hz, e_fl, first order
     - 5 Hz
     - open
   * - LOCK
     - 30 Hz, third order
     - 2 Hz, e_fl, first order
     - 2 Hz (open in mode 5)
     - 20 Hz
   * - COHERENT
     - 15 Hz, second order
     - off
     - 0.1 Hz
     - 5 Hz

A profile without a rate term clears the rate state of the loop before it. The
third-order LOCK loop's rate state wanders by some 10 to 40 Hz/s at 40 dB-Hz,
and a narrower loop that kept adding it to its frequency drifted off lock
within 150 epochs of COHERENT.

Results
=======

All figures are from ``make target4-model``: 200 seeded trials at 40 dB-Hz,
Doppler drawn over plus or minus 3 kHz, handoff errors at the corners of the
envelope (plus or minus 500 Hz and plus or minus half a tick, the signs taken
from the trial number as on the loop bench), one epoch per integration, and
the same trials in every mode. A trial succeeds on COHERENT in mode 5 and on
PLL lock declared in the other modes, within 400 epochs of the handoff.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 44

   * - Mode
     - Within 400 epochs
     - Median, 95th percentile
     - Misses
   * - 5
     - 200 of 200
     - 197, 229 epochs
     - none
   * - 1
     - 200 of 200
     - 120, 138 epochs
     - none
   * - 2
     - 200 of 200
     - 124, 151 epochs
     - none
   * - 3
     - 199 of 200
     - 143, 190 epochs
     - trial 45, ended in PULL_IN
   * - 4
     - 199 of 200
     - 143, 190 epochs
     - trial 45, ended in PULL_IN

Epochs spent in each state by the trials that succeeded:

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Mode
     - PULL_IN
     - PLL_LOCK
     - SC_ENABLE
     - AMBIGUITY
   * - 5
     - 103, 123
     - 20, 39
     - 1, 1
     - 71, 92
   * - 1
     - 102, 120
     - 16, 32
     -
     -
   * - 2
     - 103, 123
     - 20, 40
     -
     -
   * - 3 and 4
     - 120, 158
     - 22, 49
     -
     -

Each pair is the median and the 95th percentile. All 200 AMBIGUITY decisions
of mode 5 chose the right chip. In modes 3 and 4 one trial was caught in a
false lock and pulled in again. SC_ENABLE passes on its first record because
its windows have been filling since the hand-over.

The model tests (``make test``, model test_lock_model) check each review
finding:

.. list-table::
   :header-rows: 1
   :widths: 8 56 36

   * - Case
     - Run
     - Result
   * - L1
     - 12 runs in mode 5 at 3, 4 and 5 kHz of both signs, every AMBIGUITY
       decision against the truth
     - 12 decisions, none wrong
   * - L2
     - a 128-record correction with the 5 Hz DLL closed, from 0.2 tick
     - every correction lands within 0.01 tick
   * - L3
     - 24 trials at 40 dB-Hz, frequency and code at the PULL_IN exit, and
       10,000 epochs of one channel
     - PULL_IN exits within 12.1 Hz and 0.077 tick, no loss and no exit from
       COHERENT in 10,000 epochs
   * - L4
     - mode 5 at 30 dB-Hz from 5 Hz and 0.05 tick
     - fails, see below
   * - L5
     - pilot offset swept over the half cycle in steps of 0.05 cycle
     - carrier within 0.05 cycle and subcarrier within 0.09 T_s after the step

Cases L1, L2, L3 and L5 were also run once against a copy of the model with
the flawed rule of their finding, and each failed there: averaging c - s
(1 wrong chip in 12), corrections that do not refer out the DLL (each landed
0.06 to 0.10 tick off), single windows with a loss threshold on the 40 dB-Hz
tail (lock lost after 140 epochs), and both carriers stepped by the pilot's
offset (subcarrier up to 0.5 T_s off). L4 with windows fixed at their 40 dB-Hz
length failed as well, but so does the present sequence, so that run shows
nothing.

At 30 dB-Hz the sequence does not reach lock. The 40 Hz pull-in PLL on the
1 ms B1I prompt does not hold phase lock through two windows of 400 records
within the PULL_IN bound, and the channel goes to REACQ. The windows and the
AMBIGUITY limit scale with C/N0 as designed, but the pull-in profile does not.
A pull-in profile chosen by the C/N0 estimate, with a narrower PLL, is the
next step, so the rule that thresholds hold from 30 dB-Hz up is met by the
tests' design and not yet shown by a run.

What the RTL needs
==================

The sequence asks for the following beyond what lnt_chan_seq, lnt_disc and
lnt_loop do today:

* a carrier phase step of any size for each NCO at a dump, in place of the
  half-cycle step alone;
* the normalized pilot E-L in mode 5 beside the B1I one;
* windowed sums of ``Re(P)^2 - Im(P)^2`` and ``|P|^2 - n`` for the PLL prompt
  and the B1I prompt, with the window length from the C/N0 estimate;
* the FLL's cross and dot summed over a window, and their angle;
* the squared prompt sums of the hand-over;
* per channel, the moved-code count M and the sums of y and y^2 for each E-L
  estimate, the residual window, and slews at 2^22.

The standard errors need a square root and a divide, which the CORDIC's linear
vectoring gives once per record. The loop bench's ``target4_unit`` still runs
the sequence of the present RTL.
