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
code estimate is good enough for a wrong chip in under 0.1% of decisions. In
modes 1, 2 and 5 a channel that reads under 34.5 dB-Hz early in PULL_IN runs
on weak-signal profiles without a frequency pull, which carry it to COHERENT
at 30 dB-Hz.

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
   * - PULL_IN, profile choice (modes 1, 2 and 5)
     - FLL held (FREQ profile without FLL), DLL closed, coarse code
       corrections
     - 28 records after the first coarse correction landed: weak-signal
       profiles if the choice reads under 34.5 dB-Hz
     - (part of the PULL_IN bound)
   * - PULL_IN, frequency pull
     - FLL on e_f (FREQ profile), DLL closed, coarse code corrections. Left out
       on the weak-signal profiles
     - FLL frequency of the window under 100 Hz in 2 consecutive windows
     - 60 epochs, then the PLL closes anyway
   * - PULL_IN
     - PLL on the pull-in prompt with the FLL on e_fl (PULLIN profile), or the
       PLL alone (PULLIN weak), DLL closed, coarse code corrections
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
       of 6 records (100 on the weak-signal profiles). COHERENT begins when the
       chip slew has landed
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
estimate keeps one growing window of B1I E-L and one of pilot E-L. It uses the
power E-L rather than the normalized one, because the slope of
``(|E| - |L|) / (|E| + |L|)`` falls with the C/N0, to 0.37 of its nominal
value for B1I at 30 dB-Hz and 1 ms, so an estimate built on it reads the code
error at a third of its size. Each record gives

::

   a_k = |E|^2 - |L|^2,   b_k = |E|^2 + |L|^2 - 2 |N|^2

and the samples are ``y_k = c a_k + M_k`` with ``c = (g / 2) / mean(b)`` over
the whole window, g being the slope of the normalized E-L in the linear
region (``(32 - S_I) / 32`` tick for B1I, ``(32 - 3 S_C) / 48`` for the
pilot). The noise term of b has the mean 2 ``|N|^2`` because every correlator
carries the same noise power, and that of a has none, so the slope of y holds
at any C/N0. The window keeps the sums of a, a^2, a M, M, M^2 and b, from
which the mean and the spread of y follow for the final c. The two means are
weighted by their own standard errors, which come from the sample spread, so
the weights follow the C/N0 without a table. A fine correction is applied whenever the estimate is more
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

Weak signals
============

The loops of the first design were set for 40 dB-Hz. At 30 dB-Hz, with 1 ms
integrations, the prompt's SNR per record is about 1, and the FLL's frequency
noise decides the design. For a cross-product FLL over an interval T the
frequency jitter is

::

   sigma_f = 1 / (2 pi T) * sqrt(4 B_F / (C/N0) * (1 + 1 / (T C/N0)))   [Hz]

which at 30 dB-Hz gives 64 Hz for the 20 Hz FLL on e_fl (T = 1 ms), 156 Hz for
it on e_f (T = 0.5 ms), and still 14 Hz for a 1 Hz FLL on e_fl, against 15 Hz
for the 20 Hz FLL at 40 dB-Hz. The FLL adds this noise to the frequency state,
and with the strong profiles the pull-in PLL did not hold phase lock at
30 dB-Hz (case L4 failed so). The weak-signal profiles therefore run without
an FLL and without a frequency pull, and a weak channel must be handed off
within the PLL's own pull-in range.

The PLL jitter of a two-quadrant loop of bandwidth B is

::

   sigma^2 = B / (C/N0) * (1 + 1 / (2 T C/N0))   [rad^2]

and stays under 15 degrees (3 sigma within the 45 degrees of the
discriminator) at 30 dB-Hz for B up to 40 Hz on the B1I prompt. The pull-in
PLL is 25 Hz (B T = 0.025, 11 degrees), as wide as that leaves room for, since
it alone pulls the frequency in. The tracking loops on the pilot prompt, whose
C/N0 is 0.7 dB below the channel's, are 10 Hz second-order loops (B T = 0.01,
8 degrees or 0.022 cycle). They have no rate term, so no frequency-rate state
wanders in them.

Profile choice
--------------

The prompt's C/N0 estimate cannot make the choice at the start of PULL_IN.
Half a tick of code error takes 6 dB from the B1I prompt and a 500 Hz
frequency error another 3.9 dB, so a 40 dB-Hz channel at the corner of
target 4 reads as weak as a 30 dB-Hz one. The choice is instead made on the
FLL's sums over 28 records that start when the first coarse correction has
landed, with the FLL held. Each record's cross and dot are the real and
imaginary parts of ``sum(h2 conj(h1))`` over E, P and L of its two half-epoch
sums, whose mean is ``(A/2)^2 w`` for a prompt amplitude A, and the noise
correlator's ``|N|^2`` has the mean ``2 sigma^2``, so

::

   C/N0 = 10 log10(4 |sum(dot + j cross)| / (w sum(|N|^2))) + 30   [dB-Hz]

A 500 Hz error lowers this by only 0.9 dB. w = 1.93 is the signal share of the
three B1I products at ``S_I`` = 8, measured in the model with the code and
carrier on the truth (``1 + 2 R^2`` = 2.125 for an ideal chip). Below
34.5 dB-Hz the channel takes the weak-signal profiles and closes its PLL at
once. After PULL_IN the choice follows the prompt's C/N0 estimate, weak below
33.5 dB-Hz and strong above 35.5 dB-Hz.

In ``make target4-model`` the choice read at least 35.6 dB-Hz in every trial
of modes 1, 2 and 5 at 40 dB-Hz, and at most 34.0 dB-Hz in the 100 weak-signal
trials at 30 dB-Hz. Modes 3 and 4 pull in on the pilot prompt, whose
narrow BOC(1,1) peak still loses so much to the code error left by one
coarse correction that some 40 dB-Hz channels read under the threshold, so
they keep the present profiles and no weak-signal sequence is designed for
them yet. Holding the FLL
for the choice makes PULL_IN of modes 1, 2 and 5 about 35 epochs longer.

AMBIGUITY on weak signals
-------------------------

At 30 dB-Hz the code estimate needs thousands of records from the hand-over
to reach the standard error of the AMBIGUITY test, so AMBIGUITY often runs
into its bound, falls back and decides in a later pass. The estimate keeps
growing through FALLBACK, so no record is lost. The residual r carries the
subcarrier error, which at that C/N0 is no longer small against T_s/2 and
changes over the 100 ms or so of the subcarrier branch's response, so the
weak channel averages 100 residuals and its lock profile's subcarrier branch
is 2 Hz.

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
   * - PULLIN weak
     - 25 Hz, second order
     - off
     - 2 Hz
     - open
   * - LOCK weak
     - 10 Hz, second order
     - off
     - 1 Hz (open in mode 5)
     - 2 Hz
   * - COHERENT weak
     - 10 Hz, second order
     - off
     - 0.1 Hz
     - 2 Hz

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
PLL lock declared in the other modes, within 400 epochs of the handoff. No
trial took the weak-signal profiles.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 44

   * - Mode
     - Within 400 epochs
     - Median, 95th percentile
     - Misses
   * - 5
     - 200 of 200
     - 254, 285 epochs
     - none
   * - 1
     - 200 of 200
     - 158, 179 epochs
     - none
   * - 2
     - 200 of 200
     - 160, 183 epochs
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
     - 137, 159
     - 20, 37
     - 1, 1
     - 94, 122
   * - 1
     - 138, 158
     - 16, 32
     -
     -
   * - 2
     - 137, 159
     - 20, 38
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
its windows have been filling since the hand-over. Before the profile choice
and the power E-L estimate, mode 5 took a median of 197 epochs, and modes 1
and 2 took 120 and 124.

The same program runs 50 weak-signal trials of mode 5 at 30 dB-Hz from each of
two handoff errors, with the Doppler drawn as above and the code 0.05 tick
off. A trial must reach COHERENT within 8,000 epochs and then hold it on the
right chip for 3,000 epochs. The RMS errors are over those 3,000 epochs of the
trials that reached COHERENT.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 28

   * - Handoff
     - Weak profiles
     - COHERENT (median epochs)
     - Right chip
     - Held 3,000 epochs
     - RMS carrier, code, combined delay
   * - 5 Hz
     - 50 of 50
     - 50 (3,421)
     - 50
     - 50
     - 0.029 cycle, 0.0063 tick (0.088 T_s), 0.037 T_s
   * - 10 Hz
     - 50 of 50
     - 46 (3,772)
     - 46
     - 46
     - 0.029 cycle, 0.0069 tick (0.096 T_s), 0.038 T_s

The 4 misses from 10 Hz ended in REACQ, so the weak channel's pull-in range
is about 10 Hz. The code error of 0.0063 tick RMS is 0.088 T_s against the
half width of a chip of 0.5 T_s. The carrier RMS is above the 0.022 cycle of
the jitter formula, which does not count the fall of the discriminator's gain
at an SNR near 1.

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
     - PULL_IN exits within 15.0 Hz and 0.056 tick, no loss and no exit from
       COHERENT in 10,000 epochs
   * - L4
     - 2 runs of mode 5 at 30 dB-Hz from 5 Hz and 0.05 tick, each on the
       weak-signal profiles, to COHERENT and then 3,000 epochs
     - lock declared at epochs 1,376 and 1,438, COHERENT at 3,756 and 4,246,
       every epoch after it on the right chip and in COHERENT. RMS carrier
       0.028 and 0.034 cycle, code 0.021 and 0.064 T_s, combined delay 0.051
       and 0.030 T_s
   * - L5
     - pilot offset swept over the half cycle in steps of 0.05 cycle
     - carrier within 0.055 cycle and subcarrier within 0.075 T_s after the
       step

Cases L1, L2, L3 and L5 were also run once against a copy of the model with
the flawed rule of their finding, and each failed there: averaging c - s
(1 wrong chip in 12), corrections that do not refer out the DLL (each landed
0.06 to 0.10 tick off), single windows with a loss threshold on the 40 dB-Hz
tail (lock lost after 140 epochs), and both carriers stepped by the pilot's
offset (subcarrier up to 0.5 T_s off). Those runs were made before the
weak-signal profiles and were not repeated. L4 failed on the strong profiles
alone: the 40 Hz pull-in PLL beside the 20 Hz FLL on the 1 ms B1I prompt did
not pass two lock-indicator windows within the PULL_IN bound, and the channel
went to REACQ.

Weak-signal row of target 3
===========================

On the loop bench the RTL of lnt_disc, lnt_loop and lnt_chan_seq tracks a
mode 5 channel that pulls in at 45 dB-Hz and drops to 30 dB-Hz when COHERENT
is reached, against its floating-point twin on the same noise (row 12 of
``make loop-ends``). The RTL sequence has no profile choice, so the row's
setting stands for the weak-signal profiles:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Setting
     - Target 3
     - Weak-signal row
   * - ``DISC_LOCK_FILTER.SHIFT``
     - 4
     - 8
   * - ``SEQ_DWELL_SC``
     - 50
     - 1,500
   * - Lock thresholds (PLL, subcarrier, C/N0) and ``SEQ_LOSS_COUNT``
     - 0.25, 0.25, 20 dB-Hz and 20
     - unchanged
   * - LOCK profile
     - PLL 15 Hz third order, DLL 1 Hz, subcarrier 5 Hz
     - PLL 15 Hz second order, DLL 1 Hz, subcarrier 2 Hz
   * - COHERENT profile
     - PLL 10 Hz third order, DLL 1 Hz, subcarrier 5 Hz
     - PLL 10 Hz second order, DLL 0.1 Hz, subcarrier 2 Hz

With a shift of 4 the 1 ms metrics fell below their thresholds for more than
20 epochs and the channel left COHERENT. A shift of 8 smooths them over 256
records, so the thresholds and the loss count stay. The RTL's DLL stays closed
before COHERENT, and the pull-in leaves its rate state some 0.04 tick/s off
(read from the mean DLL word in a temporary trace of the row, seed 1), which a
0.1 Hz DLL worked off only over seconds, on the wrong chip. The longer
SEQ_DWELL_SC keeps the 1 Hz LOCK DLL in charge until that rate has settled.

Result (``make loop-ends``, seed 1): range RMS 0.0256 T_s (0.268 m) against
the model's 0.0258 T_s, a ratio of 0.992 (target at most 1.10), code RMS
0.0112 tick against the model's 0.0092, carrier RMS 0.0277 cycle, and the
right subcarrier chip in all 3,000 epochs. On target 3's own setting the row
left COHERENT within about 100 epochs, and with ``SEQ_LOSS_COUNT`` 200 alone
it held COHERENT at a ratio of 1.018 with the right chip in only 65% of the
epochs. The rows of ``make target3`` at 30 dB-Hz still run on target 3's
setting.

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
* for the profile choice, the FLL's cross and dot and ``|N|^2`` summed over 28
  records after the first coarse correction, with the FLL held, the magnitude
  of the complex sum compared with ``w 10^0.45 sum(|N|^2) / 4``, and a second
  set of profile numbers (PULLIN, LOCK, COHERENT) for weak channels, chosen
  then and by the C/N0 estimate with hysteresis after PULL_IN;
* the squared prompt sums of the hand-over;
* per channel, the moved-code count M and, for each power E-L estimate, the
  sums of a, a^2, a M, M, M^2 and b, the residual window (6 or 100 records),
  and slews at 2^22;
* COHERENT entered once the AMBIGUITY slew has landed, with the DLL's rate
  state cleared. The model holds the DLL open until then; on the loop bench
  the rate state the present RTL carries from pull-in made a 0.1 Hz DLL leave
  the right chip.

The standard errors need a square root and a divide, which the CORDIC's linear
vectoring gives once per record. The loop bench's ``target4_unit`` still runs
the sequence of the present RTL.
