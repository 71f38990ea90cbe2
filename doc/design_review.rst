Design review
=============

The plan was reviewed against the requirements before any RTL was written, by
reviewers who had no part in it and who worked concrete cases through it. A
second review of the plan followed. Every finding that held is listed here with
the fix carried into the specification and the test or proof that covers it.
The tests are those of ``make test`` and the proofs those of ``make formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After the loop has steered, an acquisition bin holds the apparent Doppler with the steering aid in it (0.2 ppm is 315 Hz). The channel adds the aid again, so it starts up to 565 Hz off, outside the FLL pull-in range.
     - high
     - Aids are latched at the first captured sample and subtracted from the handover words. Init words from the host or acquisition exclude the aid.
     - Channel side: ``track_aid`` (init words exclude the aid). Handover side: ``acq_handover`` and ``acq_random_handover`` (words checked against the model with nonzero aids latched at the capture), ``cold_basic`` (handover during steering, channel locks).
   * - R2
     - Satellites A, B, C give +12, 0 and -3 ns (bias +3 ns). A sets. Comparing the new set with the old satellites still measured gives a step of 0, and the output jumps to -1.5 ns. A running transition offset was also counted twice when no old satellite remained.
     - high
     - Step = (new set at k minus common set at k) plus (common set at k-1 minus old set at k-1), on raw biases, with each channel's previous residual and used flag kept. With no common satellite, raw bias at k minus raw bias at k-1.
     - ``sol_set_change``, ``sol_random``; at the top level ``multi_single_move`` and ``multi_single_reuse``
   * - R3
     - Entering holdover dropped Kp b. A loop tracking 5e-10 per day of aging holds a steady bias, so the frequency stepped and cost 118 to 354 ns over 14,400 epochs.
     - high
     - Holdover entry is a bumpless switch to Kp = 0. The second review refined what is folded into I (S3 below).
     - ``disc_holdover``, ``disc_holdover_cycle``; at the top level ``multi_signal_loss`` (holdover entry on a learned drift, every word against the fixed-point loop)
   * - R4
     - A cable delay of +200,000 ps was added to the target, while the cable already makes b late by the same amount. Pulses landed 400 ns late and a model written from the same rule agreed.
     - high
     - Offset = b + r P - d_cable + d_user, with the sign stated once. The test checks the pulse against truth with a nonzero cable delay.
     - ``timing_cable_sign``
   * - R5
     - The carrier-aiding term and the code aid, each rounded after division by 1540, leave a code-rate error of up to half an LSB (1.9 ns/s), which a 0.1 Hz DLL turns into up to 9 ns of steady pseudorange error.
     - medium
     - Both carry their division remainders, so their mean rates are exact.
     - ``track_aid`` (global code aid remainder), ``loop_random`` and ``loop_track`` (carrier-aiding remainder per channel); at the top level ``multi_steer`` (code aid words against the true code rate at every DAC step)
   * - R6
     - A time step of +60 ms at P = 10 ms left boundaries k+1 to k+5 in the past, so the strobes fired back to back and the pulse train stopped. A -200 ms step at P = 1 s placed the next pulse 200 ms wrong, because the target used the bias from before the step.
     - high
     - Every stored bias used after a step is corrected by D in the step's clock, and the schedule skips boundaries until the next is a quarter period plus 1 ms ahead. Skipped boundaries give no epoch and no pulse.
     - ``timing_steps_10ms``, ``timing_steps_1s``, ``sol_step_in_solve``, ``disc_time_step``
   * - R7
     - Drift learned at P = 10 ms and applied per 1 s epoch in holdover compensated 1% of the aging (594 ns after 14,400 epochs). The bias rate for pulse placement scaled the same way after a period change.
     - high
     - Drift and bias rate are held per ms and multiplied by the active period in ms where they are used.
     - ``disc_period_change``
   * - R8
     - A channel disabled and restarted on a new satellite loaded the old satellite's pending loop words at its first code epoch (4.5 kHz off), so reacquisition failed every time.
     - high
     - A per-channel generation number advances at every start and enable clear. Stale dumps and results are dropped, pending words are cleared, the loop state is seeded from the init record, and the deadline check is armed from the second code epoch.
     - ``track_restart``, ``loop_restart``
   * - R9
     - At 16 samples per chip and an IF of exactly fs/4 the replica sits on a fixed sample grid, so the discriminators are staircases (up to 30 ns of code error and 27 degrees of carrier phase error near zero Doppler).
     - high
     - A per-sample LFSR dither below one sample (code) and one table step (carrier) is added to the replica lookups only.
     - ``track_lowdop``, ``track_csignal_lowdop``
   * - R10
     - One 4 ms search at 38 dB-Hz put the strongest cell on the signal in 61% of trials, so 9 of 10 could not be met.
     - high
     - A passing search is confirmed by a verification dwell on a fresh capture and retried up to a host count.
     - ``acq_retry``, ``acq_fail_peak``, ``acq_fail_mixed``, ``acq_fail_all`` (dwell and attempts against the model); the detection figure of ``make acq-figure``.
   * - R11
     - The noise figures need 100 s or more of receiver time per C/N0 point, hours at sample level, and a run of the loop engine on model dumps would skip the replica quantization where R9 lives.
     - medium
     - Noise runs close the loop engine RTL around a C channel-and-signal model, bit-exact to the channel RTL including the dither, which is checked against the RTL on short sample-level runs.
     - The C model is checked against the channel RTL by ``track_cmodel_wrap``, ``track_cmodel_restart`` and ``track_csignal_basic``, and closed around the loop engine RTL by ``loop_closed``, and ``make noise-figure`` runs the noise figures this way (last run 100 s a point, Loop engine, section Thermal noise).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The bias is 0 and the cable delay 50 ns, so edge k fires 4 ticks before boundary T(k). A step of +100 ticks at that edge skips T(k), so epoch k never comes, the next target waits for it, and the pulse train stops.
     - high
     - When a step skips the boundary of an edge that has already fired, epoch k counts as solved and the next target is formed from the kept bias corrected by D.
     - ``timing_early_edge_step``, proof ``edge_target``
   * - S2
     - A step of -100 ticks at edge k, while epoch k is being solved on the old time scale, delivers +100 instead of 0 and moves pulse k+1 by 1.2 us. b_avg was also left uncorrected, so a later holdover entry folded a stale bias into I.
     - high
     - A step from an epoch's strobe up to its result is added to that epoch's results and to the values kept for the next epoch. b_avg and the last bias are corrected at the step.
     - ``sol_step_in_solve``, ``disc_time_step``, ``disc_step_view`` (the ports show every step in the clock after it)
   * - S3
     - Holdover entered while the loop is still removing a 300 ns error folds Kp b_avg into I, which makes a deliberate 1 ns/s pull-in permanent (about 14 us after 14,400 epochs).
     - high
     - Only the steady bias of the learned drift, drift P / Ki, is folded in. Drift learning rests after every loop event, and holdover starts from a reference integrator that follows I only while the drift is learned.
     - ``disc_holdover_pullin`` (28.9 ns after 14,400 epochs)
   * - S4
     - At the first valid epoch after reset the previous raw bias is the reset value 0, so a 3 ms clock offset went into the transition offset and the output bias read 0.
     - high
     - The transition offset is zero at the first valid epoch since reset. After an outage the last valid raw bias, corrected for steps, stands for the previous one.
     - ``sol_first_epoch``
   * - S5
     - A channel reused for another satellite between two epochs kept its residual history and, if the commit came late, the old satellite's prediction, so the bias stepped by the difference of the two prediction errors or by milliseconds.
     - high
     - Committed predictions and kept residuals carry the channel's generation. On a mismatch the channel has no prediction and counts as newly added.
     - ``sol_channel_reuse``; at the top level ``multi_single_reuse``
   * - S6
     - A cold-started channel has no valid transmit-epoch tick, and the host had no way to correct a running channel's tick once the navigation data is decoded.
     - medium
     - A host command adds a signed tick count to a running channel's transmit-epoch tick at its next code epoch, only while the channel's generation matches. The handover's initial value is X = start tick - 80 x chip index (Acquisition, Handover), so the pseudorange starts near zero.
     - ``track_txc``; ``acq_handover`` (initial tick against the model); ``cold_basic`` (the host corrects the handed-over channel and the solution follows)

Third review
------------

The specification as built was reviewed once more, against the requirements
only, after the fixes above. Its budgets were recomputed and hold: a loop
engine service takes 239 clocks, so twelve dumps take 2,868 clocks; an epoch
reaches its posting within 3,196 clocks, 7.46 ms ahead of the 1 ms rule at a
10 ms period; a code RAM read waits at most 15 clocks. The findings below have
no fix yet unless stated, and each open one is in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Reset, then tau = 1,000 s with an oscillator that needs 20,000 LSB. The reference integrator is set only when the first drift rest ends, so an outage before that enters holdover from 0 and the DAC falls to the centre (2e-8, 288 us after 14,400 epochs).
     - high
     - The reference integrator follows I until it is set for the first time, when the drift is first learned or by a preset. Before that the drift is 0, so holdover keeps the pull-in integrator.
     - ``disc_holdover_early``
   * - V2
     - After a 300 ns outage error the transition offset slews out at 0.1 ns per epoch for 3,000 epochs, longer than a 1,024-epoch rest, so the reference integrator takes up the ramp and a second holdover ends 1.4 us off.
     - high
     - The disciplining loop takes the solution's transition offset (``sol_toffs``), and every valid epoch whose offset differs from the last valid one sets the rest again, so the rest ends one drift time constant after the offset stops moving. The top-level connection is not yet made.
     - ``disc_holdover_slew`` (37 ns after 14,400 epochs)
   * - V3
     - Settled at tau = 1,000 s, then measure-only, then holdover: the fold uses the gain in force (0), so the command drops by Kp b_ss = 8.2 LSB, 118 ns to 1.18 us over 14,400 epochs.
     - medium
     - The reference keeps the Kp, Ki and period it was set with, and holdover entry folds Kp_ref b_ss with b_ss formed from Ki_ref and P_ref, whatever gain is in force.
     - ``disc_holdover_steer_gain`` (17 ns from measure-only, 4 ns after a gain change, over 14,400 epochs)
   * - V4
     - MODE, KP, KI and PRESET written before ``CTRL.RUN`` were copied only at the first edge, so epoch 0 ran with the reset values and sent ``DAC_CENTER`` even in measure-only mode.
     - medium
     - The RUN request also acts as a copy strobe for the disciplining loop and the time solution.
     - ``chain_measure`` and ``multi_measure`` (no DAC frame in measure-only mode)
   * - V5
     - P = 10 ms, a clamped offset of +Q and a step of -572,880 ticks at the edge: the next boundary is 368,278 ticks ahead and the schedule never moves back, so the train pauses for about the size of the step.
     - medium
     - The schedule settles the first boundary at least THR ahead: a pending boundary at least THR + P ahead is moved back by P, one per clock, also for an epoch still pending after a step. In the failing case T(k) itself is that boundary, and steps of -1.5P to -7P, at edges late and early on their boundary, no longer pause the train.
     - ``timing_negative_steps``
   * - V6
     - WIDTH 100 ms at P = 1 s, then PERIOD 10 ms copied at edge k: pulse k keeps its 100 ms width and pulse k+1, 10 ms later, merges into it.
     - medium
     - The width before the copy is limited to half the period copied at the same edge, which sets the next boundary. Two pulses can still meet when the offsets at a long-to-short change are large and of opposite sign.
     - ``timing_width_period``
   * - V7
     - The front end stops samples for 3 s: no epoch is strobed, so no pulse, no invalid epoch and no holdover.
     - medium
     - A boundary without a sample by T(k) + 8,184 is strobed in that clock as a no-sample epoch (``epoch_empty``), which the tracking bank must not latch and the time solution finds without a usable measurement. The bank sees no sample in that clock, so every latch is invalid, and ``TB_STATUS`` bit 17 shows the no-sample epoch.
     - ``timing_no_samples`` (time base and PPS only), ``multi_outage`` (whole block: no-sample epochs, automatic holdover, restart)
   * - V8
     - Weights 1, 1, 1 on +12, 0, -3 ns, then A's weight to 4: the set is unchanged, so the bias steps by 4.5 ns.
     - medium
     - The weight of every channel is kept with its residual, and a channel of the common set whose weight changed makes the epoch a set change.
     - ``sol_weight_change``
   * - V9
     - A transmit-epoch correction of -24,552 ticks on a used channel moves its residual with no set change, so the output steps.
     - medium
     - A per-channel flag from the tracking bank with the latch (``m_meas_txc``) marks a correction since the previous latch. The solution keeps it until the next valid epoch and treats the channel as newly added. The bank side and the top-level connection are not yet built.
     - ``sol_tx_correction`` (solution side, flag driven by the testbench)
   * - V10
     - ``CH_CMD.TXCORR`` is stamped with the generation current at the write, so a correction computed for satellite A lands on satellite B after a restart.
     - medium
     - The host gives the generation in ``CH_CMD`` bits 7:4, read from ``CH_STATUS`` when it computed the correction. A command with another generation is refused and sets the sticky ``CH_STATUS`` bit 13.
     - ``top_regs_txcorr`` (stale generations refused and flagged through APB); ``track_txc``, ``track_meet`` and ``track_cmodel_meet`` (refusal events against both models); ``cold_basic`` (the host's correction with its generation)
   * - V11
     - The 4-bit generation wraps after 16 advances, so an old prediction tag matches a new satellite.
     - medium
     - The time solution takes a generation lower than in the clock before as a wrap. The wrap retires the channel's active prediction set and marks its kept residual stale, so the channel counts as newly added at the next valid epoch. The tracking bank empties its pending words and correction at every advance. The loop engine's stored loop state kept its tag across a wrap until it was found at the ports (finding P1 below).
     - ``sol_gen_wrap``, ``sol_channel_reuse``
   * - V12
     - ``START`` and ``COMMIT`` in one write with an epoch strobe in the next clock tag the prediction with the old generation.
     - low
     - A commit is copied only at an epoch strobe two clocks or more after it. The new generation shows three clocks after the write, which is no later than the copy in the ``latch_done`` clock.
     - ``sol_commit_start``, ``sol_commit_epoch`` (commits zero to three clocks before the strobe)
   * - V13
     - The prediction is evaluated at the receiver's tick, so the residual is b (1 - range rate): 25 ns after ten days of uncorrected bias in measure-only mode.
     - low
     - The prediction is evaluated at T_s less the kept raw bias, rounded to whole ticks.
     - ``sol_prediction_tick``
   * - V14
     - With the dither spanning one carrier table step, the mean replica is still up to 4.07 degrees off (2.53 degrees rms), which the PLL tracks near zero Doppler: about 33% above the thermal jitter at 38 dB-Hz.
     - medium
     - The carrier table index is offset by a constant function of the NCO phase bits 29:20 (at most 46 units of 2^-12 cycle), generated with its figures, in the RTL and in both channel models (Tracking bank, section Carrier table offset). The mean replica then lies within 0.155 degrees of the NCO phase (0.059 degrees rms). A loop at rest loses no correlation, while a phase that sweeps the cycle within a dump loses 0.034 dB more. A dither spanning two steps was rejected because it leaves 0.6 degrees and loses 0.7 dB more. Before the fix the noise run gave 1.63 to 5.60 times the formula near zero Doppler, and a closed-loop run with a copy of the C channel model and the offset (10 s) lowered the jitter at 0.5 Hz from 4.24 to 1.24 degrees at 50 dB-Hz but only from 7.87 to 7.39 at 38 dB-Hz. That remainder came from the noise run's placement of its channels, which met large code cross-correlations at the same Doppler, not from the replica (Loop engine, section Thermal noise).
     - ``track_carrier_offset`` (mean replica against a floating-point mean of the table vectors at every phase position), every ``track_*`` test (the RTL against both channel models), and ``make noise-figure`` (jitter at 0.5 Hz 1.16 to 1.28 times the formula, as at 1,500 Hz)
   * - V15
     - At zero code Doppler a signal with chip edges sharper than a sample carries no information on the edge position within the sample, so the code dither cannot remove that bias.
     - medium
     - The signal models band-limit the signal as a front end does (a 2.0 MHz Gaussian filter, a scenario setting, on in every chain, multi-satellite and cold scenario). The RTL is unchanged: with a band-limited signal the dither removes the bias, at most 0.196 ns over eight offsets against a bound of 1.562 ns with the code dither of finding K2 (0.211 ns before it).
     - ``loop_bias_band_1``, ``loop_bias_band_5`` (bound at two offsets), ``make code-bias-figure`` (eight offsets, with and without the filter); every ``chain_*``, ``multi_*`` and ``cold_*`` test runs through the filter, none at zero code Doppler; ``make noise-figure`` runs every point through the filter, the 0.5 Hz points among them (code noise at 0.5 Hz 0.77 to 1.08 times the formula with the code dither over two samples)

Fourth review
-------------

The acquisition chapter was reviewed against the requirements and the
architecture after it was written, by a reviewer who had no part in it and
read no RTL. The word widths at every stage, the search and dwell clock
counts, the handover lead against the 64-tick start rule, the phase
propagation and its fold, the aid subtraction and the peak tracker were
recomputed and hold.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - With the first reset values (ratio 1.5, dwell 3.0) a Monte Carlo of the cell statistics at 38 dB-Hz found the signal in 42% of searches over four attempts, because a correct peak reaches 1.5 times the largest noise cell only about 17% of the time.
     - high
     - The reset values are the recommended settings, ratio 1.0 and dwell 3.668, derived from the model on streams apart from the figure's, and the target is measured with them.
     - ``make acq-figure`` (9 of 10 found, 0 of 10 noise detections)
   * - A2
     - A time step of +4,000 ticks between the handover sample and the start tick starts the channel 800 samples (50 chips) ahead of the signal, with no event.
     - medium
     - A waiting start record follows the step, and the engine moves its held handover tick by a step that falls before the record is issued. The transmit-epoch tick is left as it is.
     - ``track_step``, ``track_cmodel_step`` (host and handover records waiting across steps of both signs), ``acq_step``
   * - A3
     - A host warm start of the target channel on another satellite during a search is overwritten by the handover, which starts the channel on the old satellite's phase and Doppler with the new code.
     - medium
     - A host start on the target, its enable bit low or a host code write to its region after the accepted start marks the target touched, and the handover is dropped with ``HANDOVER_DROP``, the channel's status bit and ``ACQ_STATUS`` bit 6.
     - ``acq_touch``; ``cold_wrap`` (handover to a disabled channel dropped)
   * - A4
     - A host start one clock after a handover replaced the waiting handover without ``HANDOVER_DROP``, and a handover to a disabled channel was ignored without an event.
     - low
     - A host record that replaces a waiting handover raises the drop event; the disabled target is covered by A3.
     - ``track_hostmeet``, ``track_cmodel_hostmeet``
   * - A5
     - A code write during the code load of a search reaches the current search for the words not yet read, against the chapter's "next search only".
     - low
     - The chapter states the order-free rule for a word being read and that the code should be written before the start.
     - specification only
   * - A6
     - An abort with a code read in flight followed by a quick restart could take the old reply as the new search's first word.
     - low
     - The first request of a search waits for a discarded reply, which is never taken as code.
     - ``acq_abort_load``

Loop engine after the cold-start tests
--------------------------------------

The cold-start tests found faults in the loop engine's specification. The
fixes below change its chapter and were worked through the same way. None
adds a step to a service, so the service length and the budgets above stand.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A handover 37 Hz off at 50 dB-Hz: the second-order FLL overshoots, the phase-lock detector passes while the frequency sweeps through the signal's, and lock is declared with the rate integrator at 190 to 270 Hz/s. The PLL cannot absorb that rate and loses lock 20 to 31 ms later.
     - high
     - The rate integrator restarts from 0 at the hand-off, and the recommended FLL is first order (``FLL_K2`` = 0). The hand-off now starts a trial of the PLL alone, and lock is declared only after the trial passes. The wide FLL reads four quadrants, and the chapter states a pull-in range of 400 Hz.
     - ``loop_handover``, ``loop_handover_edge`` (250 Hz), ``loop_pullin``, ``loop_pullin_seed2`` and ``loop_pullin_seed3`` (400 Hz), ``loop_false_lock``
   * - L2
     - Before bit sync a C/N0 block ends at ``ms`` = 19 whatever the bit edges, so a block with a data transition loses narrowband power: a 50 dB-Hz signal read 29.5 to 35.5 dB-Hz.
     - high
     - The prompt's sign wipes the data from the estimator's inputs, and the window restarts at the hand-off, because a window that held the pull-in read 14 to 18 dB low. The chapter states a bound of -3 to +1 dB from 35 to 50 dB-Hz.
     - ``loop_cn0``, ``loop_handover``; at the top level ``multi_cn0`` (35 to 50 dB-Hz)
   * - L3
     - A dump lost to an overrun shifts ``ms`` against the code epochs, so every later navigation bit and C/N0 block straddles a bit edge until the channel restarts.
     - medium
     - The engine keeps bits 7:0 of the last transmit-epoch tick. A dump that is not one code period on is a gap, which drops the previous prompt and restarts bit synchronization.
     - ``loop_gap`` (every navigation bit against its source's bit edges)
   * - L4
     - No proof covered the loop engine's integrators against wind-up.
     - medium
     - Bounded proof that the rate, frequency and DLL states take the saturated exact sums, with the same properties in a bound checker.
     - ``loop_windup`` (depth 32), ``mw_loop_filter_chk``

Loop engine carrier loop modes
------------------------------

The carrier loop modes (wide four-quadrant FLL, narrow FLL with the PLL, PLL
trial, locked) were added after the reviews above and were reviewed against
the requirements and the loop engine, interface and tracking chapters by a
reviewer who had no part in them. Every rule relied on was then checked in
``mw_loop_lock``, ``mw_loop_disc``, ``mw_loop_filter`` and ``mw_loop_seq`` and
in the Python model, and the RTL and the model agree. These cases hold: a seeded or gap dump
gives no settle reading and keeps the count, a dump dropped for its generation
leaves the mode as it was, a trial that fails on the dump that would declare
lock returns to the narrow mode, ``N_LOCK`` below 4 starts the trial at the
first passing narrow dump, the half gain of the narrow FLL is an exact shift
of the product, and the steering aid never enters the loop words in any mode.
The wind-up proof ``loop_windup`` leaves the mode and the hand-off flag free,
and ``mw_loop_filter_chk`` checks the cleared rate integrator at the
hand-off, so both still cover the new states. The failing cases below were
run on the Python model with a dump-level signal (sinc loss, data bits, the
two-dump update delay and the code held aligned), outside the test suite.
``loop_restart`` and ``loop_false_lock``, which compare the RTL with the
model at every dump through restarts and the modes, were run and pass.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The narrow mode is left only for a trial, and a failed trial returns to it, so only a declared lock can return a channel to the wide mode. In the narrow mode the two-quadrant FLL and the Costas PLL both read zero at 500 Hz. A channel 30 Hz off at 40 dB-Hz whose signal was blanked from the dump after it entered the narrow mode drifted on noise and, when the signal returned, declared lock on the alias 500 Hz away in 1 of 12 runs after a 5 s blank and in 6 of 12 after 10 s (one more stayed narrow 1,160 Hz off). A narrow channel started 480 to 520 Hz off at 45 dB-Hz locked on the alias in 40 runs of 40. The carrier aiding then leaves the first-order DLL about 0.08 chip (79 ns) off with lock shown, a figure computed from the gains and not run.
     - high
     - Proposed: keep the four-quadrant reading in the narrow and trial modes and return to the wide mode, with the count cleared and no event, when it lies outside 125 Hz for eight dumps in a row. Built with a limit of a quarter cycle (250 Hz), where the two-quadrant reading folds, and in the locked mode as well, where the return is a lock loss with ``LOCK_LOST``. Beyond 125 Hz the reading falls at 34% to 39% of the dumps at 35 dB-Hz, and a computation for Gaussian prompts gave a return every 1,100 to 2,500 dumps on the signal, against 4e-7 to 2e-6 returns a dump beyond 250 Hz. A data transition gives one reading beyond the limit on the signal and clears the count on the alias. The count of each channel is kept in flops beside the state RAM, whose words are full.
     - ``loop_modes`` (returns from the narrow, trial and locked modes, data transitions, a gap, a reseed, the limit), ``loop_alias_step``, ``loop_blank``, ``mw_loop_lock_chk``
   * - C2
     - A lock loss keeps the rate integrator ``a``. In the wide mode with the recommended first-order FLL (``FLL_K2`` = 0) nothing changes ``a``, and it is added to ``f`` at every dump. ``multi_twelve`` reached about -50 Hz/s of ``a`` before its loss, and such a rate moves ``f`` by 0.05 Hz a dump. With the signal present the wide FLL then holds about 1.9 Hz off, and with the signal gone ``f`` runs away by 500 Hz in 10 s, beyond the four-quadrant range.
     - low
     - Clear ``a`` at a lock loss, as at the hand-off. Built for every return to the wide mode, the return of C1 included.
     - ``loop_modes`` (carrier word held after a lock loss and after a return from the narrow mode), ``mw_loop_filter_chk``, ``loop_windup``
   * - C3
     - ``CH_STATUS`` bit 2 (FLL active) and bit 1 (phase lock) are both clear during a trial of up to ``N_LOCK`` dumps, and bit 2 sets again after every failed trial with no event. The register chapter defines bit 2 only by its name and does not mention the modes, so a host cannot tell from it that a channel in a trial is being tracked.
     - low
     - State in the register chapter that bit 2 is set in the wide and narrow modes, bit 1 in the locked mode, both are clear during a trial, and a failed trial raises no ``LOCK_LOST``. Done (Interface, section Channel loop status, and Loop engine, section Phase-lock detector). The bits are kept, because a trial runs the PLL alone and has not declared lock, so neither bit would be true of it.
     - documentation only; ``loop_modes`` compares both bits and the event with the model at every dump

Carrier replica and carrier mode fixes
--------------------------------------

The fixes of findings V14, C1, C2 and C3 and the weak-signal hand-off were
reviewed against the requirements and the tracking bank, loop engine and
interface chapters by a reviewer who had no part in them, first as proposed
and then as built in ``mw_track_channel``, ``mw_loop_lock`` and
``mw_loop_filter`` and in the channel and loop models. Probabilities that rest
on noise were computed exactly from the phase distribution of a noisy prompt,
with a data transition at every bit edge with a chance of one half. Loop cases
were run on the loop engine's Python model, which the loop tests hold to the
RTL at every dump, closed at dump level or around the C channel model, outside
the test suite. On the loop engine with the return rule and the second-order
trial together, ``loop_modes`` and ``loop_alias_step`` were run on the
simulator and pass.

These cases hold. The table offset, recomputed at each of the 1,024 positions
of a quarter cycle, leaves the mean replica within 0.111 degrees of the middle
of every position, repeats every quarter cycle, is odd about each step pair
and has no step across the quarter boundary or the wrap of the 12-bit index.
Moved by at most 46 units, the dither window of 511 units still covers no more
than two neighbouring table steps. The carrier and code dithers of one sample
use different LFSR bits (the code dither of a sample is the carrier dither of
16 samples before). The index base is registered in the clock after the phase
changes, samples are at least two clocks apart, and a start sample comes at
least 64 ticks after its record, so no sample uses a stale base, and the
lookup, behind its own register, adds nothing to the path into the products. The offset
raises the correlation loss from 0.471 to 0.505 dB only where the phase sweeps
the cycle within a dump.

For the return to the wide mode, a data transition inside the eight dumps
adds one reading beyond the limit on the signal and clears the count on the
alias, and the rates below include it. The steering aid follows the DAC from
the sample where its frame ends, so a steering step leaves the four-quadrant
reading at most the 0.03 Hz of the gain rounding. A seeding dump clears the
count and the mode in every mode, a gap dump keeps the count, and a dump or
result dropped for its generation changes nothing. When the eighth reading
beyond the limit falls in the dump that starts a trial, declares lock or
fails a trial, the channel returns to the wide mode with ``a`` at 0, with no
event unless it was locked before the dump, and the C/N0 window does not
restart. A lock loss and a trial start never fall in one dump, because the
first needs the locked mode before the dump and the second the narrow mode.
The register chapter's table of ``CH_STATUS`` bits 1 and 2 in each mode agrees
with ``ch_lock`` and ``ch_fll`` as built.

For the second-order trial, the raised products stay below 2^46, because
``ep`` lies within a quarter cycle and the mantissa below 2^16, and the model
and the RTL raise the same two products. With the two-dump update delay the
trial loop has a noise bandwidth of 33.4 Hz, where the chapter gives 27 Hz
without the delay (the same computation gives the chapter's 16.5 Hz for the
configured loop), so during a trial the jitter is 1.42 times that of the
configured loop, far from a slip. A linear
model with the delay, started 5 Hz off, leaves 10.5 degrees at the end of a
50-dump trial and a largest error of 13.6 degrees after the switch, against
30.0 degrees with the third-order trial (27.3 against 60.0 degrees from
10 Hz). In the dump-level model, 100 starts 10 to 150 Hz off at a prompt
amplitude of 2.0 times the noise deviation of IP lost none of their first
locks within 2,000 dumps, against 3 with the third-order trial. The
weak-signal scenario of ``loop_weak`` on five seeds other than those of the
tests, closed around the C channel model, locked every channel by dump 1,000
and lost no lock.

The prompt amplitude at 35 dB-Hz, measured on four locked channels closed
around the C channel model, is 2.1 to 2.2 times the noise deviation of IP,
about 1 dB above the 1.8 to 2.0 times assumed in Loop engine, section
Phase-lock detector. The rates computed at those amplitudes are therefore
pessimistic for 35 dB-Hz, and the case of 1.8 times stands for about
33.5 dB-Hz.

Finding K2 came from closed-loop runs made after this review, and its fix
has not been reviewed by anyone who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - As first built, the return to the wide mode counted readings outside 125 Hz, in the locked mode as well. At 35 dB-Hz the prompt amplitude is 2.1 to 2.2 times the noise deviation of IP (measured on four locked channels closed around the C channel model), noise alone puts more than a quarter of the four-quadrant readings outside 125 Hz, and successive readings share a prompt, so eight in a row come at about 2e-4 a dump (1.3e-4 at 2.24 times, 3.7e-4 at 2.0 times). The ratio test alone loses a lock at 35 dB-Hz less than once in 10^5 dumps. A locked channel at 35 dB-Hz then raises ``LOCK_LOST`` about every 5 s: closed around the C channel model, four channels at 35 dB-Hz lost lock 17 times in 20,000 dumps each, and none without the rule. The 35 dB-Hz points of ``make noise-figure`` need lock at every dump for 98 s.
     - high
     - The return takes readings beyond a quarter cycle (250 Hz), where the two-quadrant reading folds. Noise alone then completes eight in a row at 3e-8 to 3e-7 a dump at 35 dB-Hz, and the four channels above lost no lock in 20,000 dumps each. Channels at 35 dB-Hz whose carrier was stepped 480 or 500 Hz as they turned narrow declared no lock more than 250 Hz off in 400 runs at dump level.
     - ``loop_modes`` (readings of 240 Hz keep a narrow channel, 260 Hz return it). The rates are computed, not tested.
   * - K2
     - Through the 2.0 MHz front end the code error of a channel near zero Doppler carries a sine at twice the Doppler. The image of the real signal at half the sample rate adds up over every chip edge, because every edge falls at the same sample parity, and with a code dither of one sample early and late get image terms of opposite sign. A closed-loop run with a copy of the C channel model (8 s, 50 dB-Hz at 0.5 Hz) gave 2.03 m of code noise, 2.87 times the formula, with a line of 1.78 m at 1.0 Hz.
     - medium
     - The code dither spans two samples (4 DK - 510 instead of 2 DK - 255) in the RTL and in both channel models (Tracking bank, section Replica and dither). The mean replica is then the code smoothed by a two-sample box, whose null at half the sample rate gives early and late equal image terms. The prompt correlation falls by 0.028 dB through the front end and by 0.139 dB with sharp chips. The same closed-loop run with the two-sample dither gave 0.69 m, 0.97 times the formula, with the jitter unchanged.
     - ``track_code_dither`` (mean replica over the dither at 270 fixed code phases against the box computed from the code), every ``track_*`` test (the RTL against both channel models), ``loop_bias_band_1``, ``loop_bias_band_5``, ``make code-bias-figure`` and ``make noise-figure`` (pseudorange noise at 0.5 Hz through the front end 0.77 to 1.03 times the formula)

Faults found at the ports
-------------------------

Three faults were found by tests at the top-level ports after the block was
laid out (P1, P2 and P4), and P3 has the cause of P2 in the acquisition. Their
fixes were reviewed as specification text, against the
requirements and the rest of the specification, by a reviewer who had no part
in them, before the RTL was tested. Findings P1 to P4 are the faults, and Q1
to Q8 the review's findings on the first fixes. P5 to P7 were found at the
ports later, P5 a case that P2's fix left and P7 one that P6's fix left. The
fixes of P5 and P6 had no separate review. The fix of P7 was reviewed as
specification text in the same way, and Q9 to Q14 are that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A channel locks in generation g, has its enable cleared and set 15 times and is started on another satellite, which brings the 4-bit generation back to g. Its ``CH_STATUS`` shows the old lock at once and at the next epoch, and the time solution measures it, so a residual against a code phase it does not track goes into the bias, the pulse and the DAC.
     - high
     - Every change of ``ch_gen`` invalidates the loop engine's stored state of the channel, a start or an enable clear drops the channel's pending dump, and a service whose channel changes generation between its capture and its commit writes nothing (Loop engine and Tracking bank chapters).
     - ``chain_gen_alias``, ``chain_gen_alias_small``; the loop engine and channel checkers in every loop and track test; ``loop_update`` and ``nco_integral`` proofs
   * - P2
     - Four locked satellites, and the samples stop for 7,187 clocks. The channels resume 87.8 us behind the signal, stay locked and measured, and the bias, the pulses (110 us off) and the DAC jump by the gap. A sample one clock after a used sample leaves every channel one sample behind in the same way.
     - high
     - A running or waiting channel is marked lagged at a sample off the five-clock slots and kept out of the solution until it is restarted, shown in ``CH_STATUS`` bit 14 (Tracking bank, section Missed samples).
     - ``multi_gap``, ``multi_close``, ``track_lagged``, ``track_cmodel_lagged``, ``track_cadence``; ``nco_integral`` proof
   * - P3
     - The acquisition propagates the code phase from the capture counter to the start tick at five clocks a sample, so a sample missed or added between the main capture and the handover sample hands over a wrong code phase.
     - high
     - An attempt with a sample off the five-clock cadence in that span fails at its next decision, the handover sample counting as its last (Acquisition, section Sample cadence).
     - ``acq_slip_capture``, ``acq_slip_search``, ``acq_slip_dwell``, ``acq_slip_decision``, ``acq_slip_handover``, ``acq_slip_close``, ``acq_slip_cadence``, ``acq_reset_samples``
   * - P4
     - ``MODE`` written 2 and the schedule started by ``CTRL.RUN``: ``DISC_STATUS`` reads 0x00 until the first edge instead of 0x10 (0x09 instead of 0x01 with ``MODE`` 1), because its copy of ``MODE.STEER`` was taken at edges only.
     - low
     - The copy is taken at the shadow strobe, as the disciplining loop and the time solution take ``MODE``.
     - ``top_regs_disc_status``
   * - Q1
     - The first fix of P2 marked channels only after a spacing of ten clocks or more or an ignored sample. Used samples in clocks 0, 2, 5 and 10 add a sample, so every channel runs 61 ns ahead, unmarked and measured, and the median test cannot reject a step that all channels share.
     - high
     - Every used sample off the five-clock slots marks the running channels, as in the acquisition.
     - ``track_lagged``, ``track_cmodel_lagged`` (early, late and missing samples)
   * - Q2
     - Under the same first fix, samples in clocks 0, 1, 5 and 10 and in clocks 0, 4, 5 and 10 both keep the five-clock grid, and the two halves of the rule took opposite samples as the signal's.
     - medium
     - The same rule trusts the five-clock slots alone, so both cases mark the channels and the host restarts them.
     - ``track_lagged``
   * - Q3
     - A channel whose start tick falls on a missing sample is waiting, so it was not marked. It starts one or more samples late from its record, by 81,840 ticks after a gap of 1 ms, and can be the only channel measured.
     - high
     - A start sample five clocks or more after its start tick marks the channel.
     - ``track_lagged`` (late start inside a gap, start samples five and four clocks after their ticks)
   * - Q4
     - The Errors table gave ``CADENCE`` for every marking sample, which is false at the first sample after ``CTRL.RUN``, and said the solution stops measuring at the marking sample, which a solve already under way contradicts.
     - low
     - The rows and the Missed samples section say which latches are invalid and when ``CADENCE`` is set.
     - specification text
   * - Q5
     - A start accepted in the commit clock of its channel's service leaves that service's record and ``LOCK_LOST`` of the earlier generation, while the interface said the dump was dropped.
     - medium
     - The Interface specification states that a service committed before the new generation shows keeps its record and ``LOCK_LOST``, and that no loop state or update survives.
     - specification text
   * - Q6
     - With P1's fix the loop engine acknowledges a dump whose pending bit a start cleared after the idle clock, which the checker's rule "an acknowledge goes only to a pending channel" refused.
     - medium
     - The checker allows that acknowledge only after a generation change and then requires the dump to be dropped.
     - the loop engine checker in every loop test
   * - Q7
     - Finding V11 named a known issue that P1 removes, and the Channel loop status section said the status bits read 0 until the first dump is served, where the loop engine clears them until its commit.
     - low
     - Both texts follow the fix.
     - specification text
   * - Q8
     - The acquisition chapter did not state ``stat_detected`` after an abort in the clock of a failing handover sample, and it said every marking spacing sets ``CADENCE``.
     - low
     - Both are stated.
     - specification text
   * - P5
     - A channel waits for its start tick, and the sample of its start slot comes a clock early. The next sample comes four clocks after the start tick, so the channel starts a sample late from its record, unmarked and measured (in ``multi_early`` the bias 14.0 ns and the pulses up to 14.3 ns off truth). A handover start has the same case.
     - high
     - A sample off the five-clock slots marks waiting channels as well as running ones (Tracking bank, section Missed samples).
     - ``multi_early``, ``cold_early_start``, ``cold_early_wait``, ``track_early_start``, ``track_wait_marks`` and their C-model forms; ``nco_integral`` proof
   * - P6
     - A period cut from 60 to 10 ms is copied at an edge that fires 14.25 ms before its own boundary. The time base moves that armed boundary back by the new period, so the epoch comes 10 ms early and the next pulse is placed for the boundary the edge already marked.
     - high
     - The fix of P7, under which a period copied at the edge of an armed epoch never moves that epoch.
     - ``chain_period_cut``, ``timing_period_cut``, ``timing_random_edges``; the time base checker's ``a_armed_retreat_after_step``
   * - P7
     - The case of P6 with a time step of 0, +852 or +1,584 ticks armed for the same edge. The first fix of P6 let a step at the edge move the armed epoch back, and the move used the period copied at that edge, so epoch 1 again came 10 ms early. A cut from 12 to 10 ms with a step of -871,402 ticks moved the armed epoch back by 10 ms, onto no boundary of its 12 ms schedule.
     - high
     - An armed epoch keeps the period with which it was armed, and only a negative step at its edge can move it back, by that period while it is at least THR + P of that period ahead (Time base, section Time step).
     - ``chain_period_cut_step``, ``timing_period_cut_step``, ``timing_random_edges``; the time base checker's ``a_armed_retreat_own_period``, ``a_armed_retreat_far`` and ``a_armed_far_retreats``
   * - Q9
     - The skip test in the clock after a stepped edge did not say which period's THR it uses. With THR of the armed epoch's period, the case of P7 with a step of 0 skips epoch 1 and settles boundary 2 at T(1) - 10 ms, so T(1) gets two pulses again.
     - medium
     - The skip uses THR of the period copied at the edge.
     - ``chain_period_cut_step``, ``timing_period_cut_step``
   * - Q10
     - Boundaries and epochs let every armed epoch move back, so with START 10 s ahead and a 1 s period epoch 0 would move to START - 9 s, against the start rule.
     - medium
     - The armed move-back is stated once, under Time step, as following a negative step at the epoch's edge.
     - specification text; ``a_armed_retreat_after_step``
   * - Q11
     - The two cases of Time step left out an edge between T(k) and the strobe of epoch k (a sample up to four clocks late, or a no-sample epoch and an offset below 0.1 ms). Read literally, epoch k is then never strobed after a forward step, and the pulse train stops.
     - high
     - Every epoch not strobed by the edge clock takes the second case, as the schedule already did.
     - specification text
   * - Q12
     - The first case of Time step started the check in the clock after the edge, which Boundaries and epochs excludes after a step.
     - low
     - The check starts in clock e + 2.
     - specification text
   * - Q13
     - After a skip the pending boundary is still T(k), and the text did not say that epoch k can no longer be strobed.
     - low
     - The skip disarms the strobe of epoch k.
     - specification text
   * - Q14
     - A negative step of THR + 10 ticks at an edge after its epoch was strobed lets the check settle that boundary again, so its second pulse comes as little as 1.0 ms after the first. The same step at an early edge gives 13.5 ms.
     - medium
     - None. The step repeats that boundary in the new time scale. Listed as a known issue.
     - none
