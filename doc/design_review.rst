=============
Design review
=============

Each row is a failing case found when the plan was reviewed (R1 to R21), in
a second review of its later rules (S1 to S6) and in a review of the lock
sequence (L1 to L5), with its fix and the test or run that covers it. Rows
marked "not built yet" name tests planned in the test plan. Faults that the
closed-loop tests found in the built design follow in a table of their own.

.. list-table::
   :header-rows: 1
   :widths: 34 9 33 24

   * - Case
     - Severity
     - Fix
     - Covering test or run
   * - R1. At a measurement epoch each of the three engines has about 270 bits
       per channel to latch in each of 8 cycles. Through one 64-bit RAM port
       the 24 channels would need 13 rounds, so later channels would be latched
       on later samples and their phases could not match the model.
     - Serious
     - Each engine writes the slot's state into its own 8-entry flop latch bank
       in the slot's cycle, and the banks are copied to the lnt_meas RAM
       afterwards. An epoch during the copy is counted as an overrun.
     - epoch_coincide (latched state of all 24 channels against the model
       for the epoch sample), full_load (the measurement records of all 24
       channels, copied through lnt_meas, bit-exact for every epoch of the
       run), meas_overrun (epochs during the latch and copy ignored and
       counted as MEAS_OVERRUN)
   * - R2. Shadow words applied at the next epoch instead of the next dump.
       With N = 5 the update from the integration ending at epoch 25 took
       effect at epoch 26, and a code slew there split the next integration's
       E, P and L across two code alignments.
     - Serious
     - Shadows apply at the next dump. The loop filters and the floating-point
       loop model are designed for the one-integration transport delay, and
       lateness is measured against the next dump.
     - shadow_timing (N = 5 and N = 20, commits swept around the dump)
   * - R3. A slew of -1 tick made as a phase jump at the epoch sample moves the
       tick count from 0 + f to 2045 + f. About 20 samples later a second
       epoch appears with a 20-sample partial sum, and the epoch counter and
       the NH, secondary and measurement indices run one ahead. The L replica
       also falls behind the prefetch window without an underrun flag.
     - Serious
     - A slew is a signed code-rate offset of at most half the tick rate, held
       for a counted number of samples from a dump. The code phase stays
       continuous and only moves forward.
     - slew (both signs, across an epoch)
   * - R4. The engine writes slot k back L cycles after reading it. With
       L = 2, slots 6 and 7 are written back in cycles 8 and 9, the cycles
       first given to host access, so a restart of channel 7 written in
       cycle 8 was overwritten by the old run's write-back in cycle 9.
     - Serious
     - Host and loop access use the two cycles in which the write port is
       free, and a channel start commits its whole context in one write that
       replaces the slot's write-back.
     - restart (every slot position of one engine while the others carry
       traffic). The formal proof of the slot scheduler is not run yet.
   * - R5. Channel 5 restarted in the middle of a half-epoch kept up to
       20,000 old samples in its accumulators under the new generation, and a
       stale loop write could apply the old satellite's +30 kHz to the new one
       at -20 kHz. Pending shadows and prefetch contents also survived.
     - Serious
     - Shadow writes carry the generation and mismatches are dropped and
       counted. A start clears pending shadows, refills the three prefetch
       buffers before the start sample and makes the slot's first sample load
       its accumulators.
     - restart (a stale host commit and an old partial sum in flight). A stale
       loop write waits for lnt_loop.
   * - R6. The pilot secondary-code phase is learned while the PLL runs the
       two-quadrant discriminator, which may hold the carrier half a cycle
       off. Switching to four-quadrant then reads plus or minus pi and slips
       half a cycle. A phase write landing mid-integration with a negative
       secondary chip made the wiped and unwiped halves cancel.
     - Serious
     - The secondary phase applies at a dump. lnt_chan_seq checks the sign of
       the wiped pilot prompt, corrects a negative one with a half-cycle
       carrier step at a dump, and only then switches discriminators and
       allows integrations over 10 epochs.
     - loop_unit (a negative wiped pilot sum asks for one half-cycle step
       and confirms at the dump where it applies, a positive one confirms at
       once), joint_coherent and joint_b1c_data_wrap (make test-long: the
       pilot confirmed in closed loop at the top level, then integrations
       past 10 epochs)
   * - R7. With B1C hypotheses half a B1C chip apart, a true delay a quarter
       chip from both neighbors correlates at 0.25 (a 12 dB loss), a side
       hypothesis 0.75 chip away reads the same, and the handoff error could
       reach 1.5 B1I chips. Bins of 500 Hz with 4 ms coherent blocks put a
       zero of the sinc 250 Hz from a bin center. A 0.66 s search also aged
       the result by up to 0.21 tick.
     - Serious
     - Hypotheses every half tick (a quarter of a B1C chip, 80 passes for
       B1C), bin spacing at most 1/(2T) and checked by the registers, and a
       confirmation search on a fresh snapshot before handoff.
     - acq_unit (B1C and B1I signals with the true delay midway between
       hypotheses and the Doppler midway between bins, detected and within
       tolerance of the truth; STEP_OK and the refusal at every block length
       and one word over; a sequencer request confirmed on a fresh snapshot
       with the carried code phase), test_acq_model
   * - R8. The B1I acquisition center was given as +14.322 MHz while B1I sits
       at -14.322 MHz. Mixing moved it to -28.644 MHz, which aliases to
       +3.356 MHz at 8 Msps, so legacy B1I could not be acquired.
     - Serious
     - The center is the signal's baseband frequency, with the sign convention
       of the tracking NCOs.
     - acq_unit (a mode 1 sequencer request searches at center -LOOP_F_SC and
       finds a B1I signal at -44.85 kHz within 0.3 tick and 250 Hz of the
       truth)
   * - R9. A second-order DLL at its top bandwidth of 5 Hz needs about 430 ms
       to bring a half-tick error below T_s/2, before any time for FLL
       pull-in, subcarrier lock and ambiguity resolution, so coherent lock in
       400 epochs was out of reach.
     - Serious
     - PULL_IN always makes one code correction from averaged E-L, applied as
       a slew, and the specification gives an epoch budget per state.
     - pullin_unit (50 seeded trials at 40 dB-Hz from 500 Hz and half a
       tick, misses printed, with the frequency-pull phase and two code
       corrections) fails and is a known issue: 41 of 50 declare PLL lock
       within 400 epochs. make target4 (200 trials per mode): 173 of 200 in
       mode 3 and 66 of 200 reach COHERENT in mode 5, against 95%. loop_unit
       runs pull-in trials at 60 dB-Hz, 50 of 50 lock
   * - R10. A phase moved anywhere at the epoch sample needs up to 6 reads per
       channel within the next round, and two channels starting together need
       12, more than the shared code SRAM port gives, so chips would run out.
     - Serious
     - Covered by the fixes of R3 (slews are rate offsets) and R5 (a start
       fills its buffers before the start sample).
     - start_all_engine (all eight slots of one engine start together, chip
       underruns read zero), host_wait (all 24 channels on one context
       restarted at once, chip underruns zero and every host SRAM access
       within its limit), full_load (24 channels started 37 samples apart,
       CHIP_UNDERRUN zero)
   * - R11. N = 8 after bit sync gives integrations that straddle the 20 ms
       B1I bit edge and cancel on a bit flip.
     - Minor
     - In modes with B1I data N must divide 20, and another value is refused.
       Integrations longer than one epoch start only after bit sync.
     - axil (N = 8 refused in a B1I data mode), bit_edge (bit transition
       mid-integration, before and after NH sync)
   * - R12. A host NCO update spread over several registers, with a dump
       between the writes, ran a new carrier word with the old code word.
     - Minor
     - A commit write makes the pending set, and nothing applies before it.
     - torn_update (a five-field host update whose writes straddle a dump, or
       whose commit meets it, applies whole or not at all, dumps bit-exact to
       the model)
   * - R13. With c = 0.2 T_s and s = 0.9 T_s, round(-0.7) = -1 gives a
       combined delay of -0.1 T_s at the start of the frame.
     - Minor
     - The combined delay is reduced modulo the 18,000-epoch frame.
     - comb_delay_corners (measurement records with c - s exactly half a
       subcarrier chip and across the frame wrap, against the formula),
       joint_coherent (make test-long: the combined delay valid in COHERENT
       and within 0.143 T_s of the signal)
   * - R14. An E-L spacing of 2 chips puts E and L on the correlation zeros in
       lock, and the normalized discriminator becomes noise over noise.
     - Minor
     - The B1I spacing range is 1/16 to 1.5 chips.
     - axil (register limits), spacing_limits (dumps at both ends of both
       ranges), spacing_track (make test-long, closed-loop tracking at 1/16
       and 24/16 B1I chip and at 1/16 and 8/16 B1C chip, every record matching
       the replay)
   * - R15. 24 channels that lose lock together meet a 4-entry acquisition
       queue.
     - Minor
     - A pending request bit per channel in lnt_chan_seq holds requests until
       the queue has room.
     - seq_unit (a pending request per channel, taken in turn, cancelled on a
       stop), acq_unit (a channel left waiting while the queue is full),
       reacq_request (REQ_PENDING and CHAN_EVENT at the top level with the
       queue full). acq_reacq_all (make test-long) loses lock on all 24
       channels at once at the top level and passed at seed 1 in the
       simulator (117.8 million core cycles). acq_reacq_all_queue (make
       test-long) does the same with the engine off, so that channel requests
       fill the queue, and checks that each channel is handed off once and
       that nothing is left queued; passed at seed 1 in the simulator
       (110.5 million core cycles)
   * - R16. A secondary-code SRAM of 65,536 bits holds 36 pilot secondary codes,
       fewer than the 63 PRNs.
     - Minor
     - A secondary-code SRAM of 4,096 x 32 in two macros.
     - sec_ram_full (63 pilot secondary codes loaded, the last ending on the
       last word, and channels tracking bit-exact on entries 62 and 27)
   * - R17. The text called the BPSK(2) peak four times wider than the BOC(1,1)
       main peak. It is 1.5 times wider.
     - Minor
     - Figure corrected. Pull-in on B1I stands.
     - None needed, a corrected figure
   * - R18. The text put the loop at 25% busy. 24 records of about 240 cycles
       per millisecond is about 1.5%.
     - Minor
     - Figure corrected.
     - None needed, a corrected figure
   * - R19. A running peak plus the best value outside its window lost a value
       that fell outside the window only after the peak moved, and the ratio
       read 4.0 instead of 1.33.
     - Minor
     - The search keeps a list of peaks with positions and takes the second
       from it, and the model uses the same rule (refined by S6).
     - acq_unit (two copies of a signal one tick and one bin apart fill one
       entry and the second peak is below the weaker copy), test_acq_model
       (the neighbourhood across bins and across the code wrap, tie rules)
   * - R20. The worst record burst during an 800-cycle DMA stall is about 430
       words, close to a 512-entry FIFO.
     - Minor
     - Record formats fixed in the specification and a 1,024-entry record
       FIFO, whose peak level the host reads in DMA_FIFO_PEAK.
     - full_load (make test-long, make full-load): all 24 joint channels
       with the subcarrier branch closed, dumping in the same rounds and
       completing their B1I symbols at the same dump, beside a B1C search,
       with AXI stalls of 1 to 800 cycles. Over its 20.25 ms window the
       record FIFO peaked at 236 of 1,024 words (seed 1, in the simulator),
       with RECFIFO_OVERFLOW and every other loss counter zero. The
       measurement epochs of that run did not fall on the symbol dump, so
       the 504-word burst of the specification did not occur in it.
       full_load_ci (make test) runs the same steps with a 2-epoch window,
       recfifo_peak (make test) checks the register against the words the
       FIFO takes, and loop_stall (make test-long) runs 24 channels to lock
       under the same stalls
   * - R21. Grid quantization plus search aging gave a handoff error of about
       0.71 tick, beyond the envelope that pull-in is designed for.
     - Minor
     - Covered by the confirmation search of R7, which bounds it to about
       0.3 tick and 250 Hz.
     - acq_unit (the confirmed B1I result of a sequencer request within 0.3
       tick and 250 Hz of the truth)
   * - S1. Near 0 Hz apparent Doppler an 8-phase carrier table lets the B1C
       carrier settle up to 1/16 cycle off, because the PLL sees no error
       inside one table step. That biases the subcarrier delay by T_s/8,
       about 1.3 m.
     - Serious
     - A 32-entry table of 3-bit values chosen for the means of neighbouring
       entries, addressed with a specified per-channel LFSR dither that
       spreads over two table steps and a phase correction looked up by phase
       bits 29:24. The model uses the same table, dither and correction.
     - zero_doppler (dumps at 0 Hz apparent B1C Doppler bit-exact to the
       model), zero_doppler_loop (make test-long, joint mode in closed loop at
       0 Hz with the carrier started 0.06 cycle off. Its simulator run gives a
       mean combined delay error of -0.004 T_s over the last 50 epochs,
       against T_s/32, from the RTL before the phase correction) and make
       carrier-study (parked-carrier bias at most 0.0006 cycle over 384
       phases; the 0 Hz rows of target 3 in closed loop: ratio 1.054 at
       40 dB-Hz and 1 ms, 1.054 at 50 dB-Hz and 1 ms, against 1.10)
   * - S2. A B1C pilot E-L spacing of 12/16 chip puts E and L at plus and minus
       3/8 chip, beyond the BOC(1,1) zeros at 1/3 chip. The DLL can then settle
       0.1875 chip from the peak, about 55 m.
     - Serious
     - B1C spacing limited to 1/16 to 1/2 chip, and larger values refused
       with SLVERR. B1I keeps 1/16 to 1.5 chips.
     - axil
   * - S3. A restart stages the new run's prefetch buffers and loop state
       while the old run still uses them. The old run refills the buffers with
       satellite A's code, and a queued record of an old integration
       overwrites B's freshly initialized loop state.
     - Serious
     - The start stops the slot and advances the generation, waits until
       lnt_dump and lnt_loop report nothing in flight for the channel, then
       initializes their state, fills the prefetch buffers and commits the
       context at the start sample.
     - restart (the old run's partial sums and a stale commit are in flight),
       restart_in_flight (a channel restarted with lnt_loop state in flight
       while the other slots carry traffic), and the lnt_loop checker (every
       row write-back and shadow write after a start carries the new
       generation)
   * - S4. In BPSK-like mode the subcarrier loop is open and the B1I prompt
       phase is arbitrary. Bit sync on the sign of the prompt fails when the
       prompt sits near quadrature.
     - Serious for BPSK-like mode
     - NH sign changes are taken from Re(P_k conj(P_k-1)) < 0 of consecutive
       complex prompts, and B1I symbols are delivered as complex sums.
     - loop_unit checks the NH phase that bit sync writes in modes 1, 2 and 5,
       but with the carrier in phase, so a prompt near quadrature is not
       reached there. At the top level joint_bpsk_bit_sync (make test-long, a
       random B1I carrier phase offset) finds the NH phase
   * - S5. lnt_nco and lnt_dump could each decide where an integration ends.
       With N = 7 they drift apart at the 18,000-epoch wrap, because
       18,000 = 7 x 2571 + 3.
     - Serious
     - lnt_nco alone decides, takes a new N only at a dump, and marks the
       partial sum that closes an integration as last. lnt_dump closes on that
       flag.
     - n7_wrap (N = 7 across the wrap), epochs_change_queued (a change of N
       while partial sums are queued, applied at a dump), joint_b1c_data_wrap
       (make test-long: N = 7 with a confirmed pilot across the wrap)
   * - S6. One strong correlation peak, spread over neighboring hypotheses
       and Doppler bins, can fill the four-entry peak list and hide the real
       second peak, so the ratio test passes on a false detection.
     - Serious
     - One entry per code-phase neighborhood (plus or minus 3 hypotheses) is
       kept across all Doppler bins, and a new value replaces the entry of its
       neighborhood only if larger. The second peak is the largest entry
       other than the first.
     - acq_unit (the spread pair of peaks rejected), test_acq_model
   * - L1. AMBIGUITY chose the chip as round(mean(c - s)). At 3 kHz the
       delay moves one T_s every 18 epochs, so c - s steps by a chip that
       often, the window's mean lags the present value, and the slew put the
       code 1 to 2 T_s off in COHERENT.
     - Serious
     - The residual r = (c - s) - round(c - s) is averaged, referred to the
       first residual of the window, and the chip comes from the code
       estimate (doc/lock_sequence.rst).
     - test_lock_model L1 (12 runs at 3 to 5 kHz of both signs, every
       decision checked against the truth); make target4-model counts every
       decision
   * - L2. With the 5 Hz DLL closed, a correction from E-L averaged over
       100 epochs from 7 T_s off read 3.3 T_s while the DLL had already
       brought the error to 0.6 T_s, so it landed at -2.7 T_s and the DLL
       integrator kept pushing.
     - Serious
     - Each E-L sample is taken with the code moved so far (slews and the
       DLL's word), the move since is subtracted, and the DLL integrator is
       cleared when a correction applies. In mode 5 the DLL is held open from
       the hand-over to COHERENT.
     - test_lock_model L2 (a 128-record correction with the DLL closed, code
       error printed before and after)
   * - L3. Exit and loss tests were set for one look. The filtered FLL
       error crossed a 25 Hz threshold on a quarter of looks with 50 Hz left,
       and a loss test of 0.5% per window dropped lock in most 10,000-epoch
       runs.
     - Serious
     - Every test passes on 2 consecutive windows, a loss takes 3 consecutive
       windows below a lower threshold, and a false lock 500 Hz off is caught
       by the FLL's window frequency.
     - test_lock_model L3 (no early PULL_IN exit in 24 trials, no spurious
       loss in 10,000 epochs at 40 dB-Hz)
   * - L4. Thresholds set on the 40 dB-Hz tail reject a locked pilot at
       30 dB-Hz, and a margin set for the 40 dB-Hz residual gives the wrong
       chip in about 12% of decisions there.
     - Serious
     - Lock indicators are noise-corrected and their windows grow with the
       C/N0 estimate. The AMBIGUITY limit is on the code estimate's standard
       error from its own sample spread, and the estimate uses the power E-L,
       whose slope holds at low C/N0. Below 34.5 dB-Hz the channel takes
       weak-signal profiles without FLL or frequency pull.
     - test_lock_model L4 (lock, the right chip and 3,000 epochs of COHERENT
       at 30 dB-Hz); make target4-model (50 weak-signal trials from 5 Hz and
       50 from 10 Hz)
   * - L5. With the B1I prompt locked and the pilot 0.2 cycle off, stepping
       both carriers by the same 0.2 cycle left the subcarrier 0.4 T_s off,
       and near a quarter cycle the branch started on its unstable edge.
     - Serious
     - Each NCO steps by its own prompt's offset from the same windows, both
       at one dump, and the record before the step lands is left out.
     - test_lock_model L5 (pilot offset swept over the half cycle, carrier
       and subcarrier errors printed after the step)
   * - L0. The lock sequence of the first plan reached COHERENT in 29% of
       the target 4 trials, and the floating-point model missed the same
       trials.
     - Serious
     - The sequence is redesigned (doc/lock_sequence.rst): every state ends
       on a convergence test, the PLL moves to the pilot prompt by a measured
       carrier phase step, and AMBIGUITY decides on the code estimate's
       standard error. The floating-point model follows it; the RTL does not
       yet.
     - make target4-model (200 of 200 in mode 5 in the model); make target4
       on the RTL is still on the first sequence


Faults found in closed-loop testing
===================================

.. list-table::
   :header-rows: 1
   :widths: 34 9 33 24

   * - Case
     - Severity
     - Fix
     - Covering test or run
   * - B1I power loss. The subcarrier lock metric Jbar / Kbar divided the
       in-phase B1I prompt power by the whole B1I prompt power, two terms
       that fall together, so after a 35 dB drop of B1I power SC_LOCKED held
       for about 23 epochs and the channel stayed in COHERENT.
     - Serious
     - The metric is Jbar / (Pbar - Nbar), the in-phase B1I power against
       the PLL prompt's signal power, which does not follow B1I.
     - loop_unit (SC_LOCKED clear within SEQ_LOSS_COUNT epochs of the drop,
       FALLBACK with SC_LOSS, the retry back to COHERENT), joint_b1i_loss
       and joint_fallback (make test-long, at the top level, with the drop
       checked in the dump records)
   * - Stop record. The sequencer's request for the record with which a
       channel leaves tracking reached lnt_loop after the stop had moved the
       generation on, so STALE_DROP counted one at an ordinary loss of lock.
     - Minor
     - The record that stops its channel leaves the queues without a loop
       request.
     - seq_unit, loss_track_off (24 losses of lock under loop load, STALE_DROP
       0)
   * - TRACK_EN. Clearing CTRL.TRACK_EN stopped only running and starting
       channels, so stopped channels kept their acquisition requests.
     - Minor
     - The falling edge of TRACK_EN acts as STOP on every channel and
       withdraws every request.
     - seq_unit, loss_track_off (with four requests queued and 20 pending,
       every channel back in IDLE with no request)
   * - Integration backlog. With the dump queue's output held, the next
       queued integration of a channel entered lnt_disc 16 cycles after the
       one before it, while that one was still in lnt_disc and lnt_chan_seq.
       It sampled sequencer levels one record old, and both units had two
       read-modify-write passes of the channel's state in flight.
     - Serious
     - lnt_disc starts no integration of a channel that still has a record
       in lnt_disc or in lnt_chan_seq (seq_busy on the discriminator
       interface). The held integration waits at the queue head, about 110
       cycles plus 50 for each loop request ahead.
     - late_update (make test-long: the one-record-per-channel assertions of
       both units hold through two held dumps, LATE_UPDATE reads 2),
       full_load_ci (normal flow unchanged)
