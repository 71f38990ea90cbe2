Known issues
============

Tests that fail, targets not met and open findings are listed here, one line each with its reason. The four ``loop_modes`` tests below run in ``make test-long``, outside CI.

Failing tests
-------------

- ``multi_twelve``: channels 1 (35 dB-Hz), 6 (36 dB-Hz) and 10 (37 dB-Hz), warm-started about 19 Hz off, do not reach phase lock within the test's 250 ms (1 of 3,879 checks). The signals pass through the 2.0 MHz front end, whose correlation loss of about 1.0 dB falls whole on the C/N0 at the correlators, so these channels work at about 34 to 36 dB-Hz, and their lock time is spread by failed trials (Loop engine, section Hand-off at low C/N0). No ``LOCK_LOST`` is raised. With sharp chips and the third-order trial channel 1 lost its lock at 280.5 ms in the ring of the PLL after its hand-off, and with sharp chips and the second-order trial it locked at 114.6 ms and kept it, with only channel 6 late. With sharp chips on the present RTL, with the carrier table offset and the two-sample code dither (run outside the test list), channel 1 locked at 112.6 ms and channels 6 and 10 were late. Every other check passes: the range error is rejected at every epoch, the bias is within 0.6 ns of truth and every dump of every channel equals the C bank model. ``make multi-long`` (the same scenario over 100 valid epochs, seed 11) was run with sharp chips and the second-order trial and failed on 1 of 18,508 checks, the 35 and 36 dB-Hz channels late, with no ``LOCK_LOST`` over the 100 epochs.
- ``loop_modes_blank_5s``: after 5 s without signal in an FLL mode every channel came back outside the pull-in range, two more than 400 Hz off (443 and 756 Hz) and three more than a chip off (1.45 to 1.64 chip), so the relock after the return could not be checked. Channel 6 (443 Hz and 0.05 chip off) locked on the signal anyway, and the other three never locked. No channel locked off the signal. The wander is the one the loop engine chapter states (section Pull-in range).
- ``loop_modes_blank_10s``: after 10 s without signal in an FLL mode every channel came back outside the pull-in range. Two came back 736 and 1,495 Hz off and never locked, and two came back within 400 Hz but 0.15 chip off, beyond the 0.13 chip of the chapter's pull-in statement, and locked on the signal anyway. The relock after the return was therefore not checked. No channel locked off the signal.
- ``loop_modes_lost``: after a lock loss without signal the carrier of three of four channels left the 400 Hz pull-in range within 3 s (worst 433 to 696 Hz), although every channel came back within 400 Hz and locked again. The test asks that a lost channel stay within the range it can pull in from, and the loop engine chapter now states instead that a channel without signal wanders in the wide FLL (section Pull-in range).
- ``loop_modes_lost_seed2``: as ``loop_modes_lost``, every channel left the 400 Hz pull-in range without signal (channels 4, 7 and 10 by 407 to 511 Hz). Channel 1 reached 657 Hz off, came back 563 Hz and 0.79 chip off and never locked again. The other three came back within the range and locked again.

Each of these tests may fail only as the table below gives. A row names the test, a number of failing checks and a pattern (a Python regular expression) that the log line reporting each of those checks matches in full. Every row was compared with the log of a present run of its test.

========================= ====== ===================================================================================
Test                      Checks Log line of each failing check
========================= ====== ===================================================================================
``multi_twelve``          1      ``ERROR: cycle \d+: channels 0xbbd of 0xfff locked within 250 ms``
``loop_modes_blank_5s``   1      ``ERROR: no channel came back inside the pull-in range, so no relock was checked``
``loop_modes_blank_10s``  1      ``ERROR: no channel came back inside the pull-in range, so no relock was checked``
``loop_modes_lost``       1      ``ERROR: channel 4: \d+ dumps without signal beyond 400\.0 Hz \(worst \d+\.\d Hz\)``
``loop_modes_lost``       1      ``ERROR: channel 7: \d+ dumps without signal beyond 400\.0 Hz \(worst \d+\.\d Hz\)``
``loop_modes_lost``       1      ``ERROR: channel 10: \d+ dumps without signal beyond 400\.0 Hz \(worst \d+\.\d Hz\)``
``loop_modes_lost_seed2`` 1      ``ERROR: channel 1: \d+ dumps without signal beyond 400\.0 Hz \(worst \d+\.\d Hz\)``
``loop_modes_lost_seed2`` 1      ``ERROR: channel 4: \d+ dumps without signal beyond 400\.0 Hz \(worst \d+\.\d Hz\)``
``loop_modes_lost_seed2`` 1      ``ERROR: channel 7: \d+ dumps without signal beyond 400\.0 Hz \(worst \d+\.\d Hz\)``
``loop_modes_lost_seed2`` 1      ``ERROR: channel 10: \d+ dumps without signal beyond 400\.0 Hz \(worst \d+\.\d Hz\)``
``loop_modes_lost_seed2`` 1      ``ERROR: channel 1 unlocked at dump \d+, \d+ dumps after the signal returned``
``loop_modes_lost_seed2`` 1      ``ERROR: channel 1 carrier -?\d+\.\d\d Hz off after the return, bound 2\.00 Hz``
========================= ====== ===================================================================================

Targets not met
---------------

- PLL jitter (``make noise-figure``, 100 s a point): 1.27 and 1.28 times the thermal-noise formula at 35 dB-Hz (1,500 Hz and 0.5 Hz) and 1.21 and 1.23 at 38 dB-Hz, outside the 20% limit. The other eight points lie at 1.15 to 1.18. The update delay (16.5 Hz instead of 15 Hz), the carrier table's 0.505 dB, the sharp replica's 0.26 to 0.29 dB against the 2.0 MHz front end and, at low C/N0, the arctangent discriminator give 1.15 at high C/N0, 1.20 at 38 dB-Hz and 1.23 at 35 dB-Hz by computation, and the rest is not accounted for. This is the third figure toward the target (after the first run and the run on the carrier loop modes), so it stands as measured.
- Pseudorange noise at 35 dB-Hz (``make noise-figure``, 100 s a point): 0.76 times the formula at 1,500 Hz and 0.77 at 0.5 Hz, below the 20% limit. The DLL divides by E + L, which at low C/N0 holds much of the noise, so the discriminator's slope falls to 0.77 of its nominal value and the DLL's bandwidth to about 0.4 Hz. Computed for the discriminator alone, the ratio is 0.75 at 35 dB-Hz and 0.90 at 38 dB-Hz.
- Cover points of the test plan (``make coverage``): 67 of 70 were hit in its last full run, so ``make coverage`` failed. The three missed points (``c_w1c_own_clock``, ``c_push_pop_full`` and ``c_search_first_phase``) are now hit by ``top_regs_irq``, ``fifo_long_records`` and ``acq_wrap_zero``, and the four points of the return to the wide FLL, added since, by ``loop_modes``, each in a coverage run of those tests alone. ``make coverage`` has not been run again since.

Targets not measured
--------------------

- ``make pnr`` does not lay out the acquisition's capture RAM and own logic, or the time solution's own logic. The tracking bank (88,763 cells with twelve channels), the search core (41,071 cells) and the noncoherent store (45,650 cells, both at the smallest acquisition size) are over the 40,000-cell limit, so they are laid out at reduced sizes: the bank whole with two channels (``MW_NCH=2``, 21,009 cells), and the search core and noncoherent store with 32 correlators (``MW_ACQ_TAPS=32``, 11,351 and 13,256 cells). The twelve-channel bank and the 128-correlator search are not laid out. The time solution (57,744 cells) is laid out as its eight modules.
- The layout stops at the routed netlist. The GDS is not merged, and no DRC or LVS run of the kit's own decks has been made. The design rule count is the router's own check of the final layout.
- Line and branch coverage (``make coverage``) is not part of CI, because it takes about 30 minutes with two jobs (41 minutes on a loaded machine). It leaves out the whole-block tests (chain, multi-satellite and cold start) and the unit tests listed in its skip list, which under Verilator run past the runner's 600 s limit or reach no line the other tests miss. A cover point that only those tests reach is not counted.

Open review findings
--------------------

No review finding is open.

Other weaknesses
----------------

- Carrier aiding moves the code with the wandering carrier, so a channel without signal for 5 to 10 s often comes back with its code more than a chip off (up to 5.8 chip in ``loop_modes_blank_10s``) and cannot lock again even when its carrier is close. Nothing in the status outputs tells the host that such a channel has no signal.
- A hand-off one bin off (500 Hz), which the acquisition target allows, lies outside the 400 Hz pull-in range. In the weak-signal tests at 35 to 38 dB-Hz, 11 of 22 channels handed over 500 Hz off locked on the signal and 11 were driven 290 to 1,480 Hz away and never locked. In ``loop_modes_alias`` on three seeds, 6 of 12 starts 480 to 520 Hz off at 38 dB-Hz and 1 of 6 at 45 dB-Hz were driven away.
- Below 38 dB-Hz the loop engine chapter bounds the time to phase lock only for starts up to 150 Hz off. The weak-signal tests hold starts from 150 to 400 Hz at 35 to 37 dB-Hz to the same 1,000 dumps as a bound of their own, and their 31 starts within 400 Hz locked at dumps 117 to 647.
- The acquisition target at 38 dB-Hz is met with little margin. On the model's derivation streams one attempt finds the signal 46% of the time, so four attempts find it with a chance of about 0.91, and ten seeded signals give 9 or more with a chance of about 0.77 (``make acq-thresholds``). ``make acq-figure`` found 9 of 10 on its own seeds.
- A set change whose step is within ``SLEW_LIMIT`` leaves the transition offset at zero, so the output bias jumps, the loop pulls the jump in and the drift rest is not set for it.
- When every signal goes while the samples go on, the channels keep their phase lock until the lock detector gives up, and their measurements of noise enter the solution and steer the loop until then. In ``multi_signal_loss`` that lasted seven epochs (70 ms at 10 ms periods), with the bias up to 0.8 ns off truth. The last of these biases is the one that holdover keeps, so the pulses of that holdover are not checked against truth.
- ``multi_signal_loss`` learns its drift within the run, from a loop with a 1 s time constant that has not settled on the oscillator's ramp and, in its last seven epochs, from measurements of noise. The drift it carries into holdover is -0.6 LSB/ms against a true aging of -10 LSB/ms. The test checks that every holdover word and the ``DRIFT`` register follow the model's drift exactly, not that the drift is accurate. Drift accuracy over a long holdover is measured at the unit level only (``make holdover-figure``).
- ``multi_dac_sat`` holds the word only at ``DAC_MAX``. The low limit (``DISC_STATUS`` bit 2, ``STATUS`` bit 3) is compared with the model at every posting but is never reached at the top level. The recovery is checked against the epoch that the held integrator allows, not against an independent settling time, because over a run this short the noise of the bias (about 0.3 ns) is a large part of the fall (about 1 ns) that ends the clamp.
- ``multi_cn0`` checks one reading per channel against the loop engine's bound widened by three spreads of a single window, while the chapter states the bound for the mean of the estimates.
- A holdover entered during a pull-in that follows no loop event (for example a phase hit on the oscillator) still carries that pull-in into holdover, because the drift rest is not triggered.
- After a negative time step at an edge that fired before its boundary, that epoch stays pending and the next pulse follows one period after it, so the gap can be up to one period longer than after a step at an edge that fired after its boundary (at most about two and a half periods). When that edge also copies a new period, the pending epoch keeps its own period, so the gap can reach THR + P of the old period plus the new period (about 136 ms for a cut from 100 ms to 10 ms).
- The chain testbench's signal and clock truth cannot follow a nonzero time step, so no top-level test with signals runs one. The period cut with a step at the same edge runs there with a step of zero (``chain_period_cut_step``), and with steps of +852, +1,584, -871,402 and -2,670,010 ticks in the time base testbench (``timing_period_cut_step``).
- After a negative time step at an edge that fired after its epoch was strobed, the check can settle a boundary that already had its pulse before the step, if it now lies at least THR ahead. That boundary then gets a second pulse in the new time scale, as little as THR - Q (about 1.0 ms) after the pulse of the stepped edge.
- At a change from a long to a short period with large offsets of opposite sign, the next edge can still fall while the pin is high, so the two pulses meet.
- The C/N0 estimator read up to 20 dB low before bit sync, because blocks straddled data transitions, and a window that held the FLL pull-in read 14 to 18 dB low (every chain run reported 29.5 to 35.5 dB-Hz at 50 dB-Hz). The estimator now wipes the data with the prompt's sign and restarts its window at the hand-off, and ``loop_cn0`` checks it from 35 to 50 dB-Hz. No test checks the C/N0 at the top level, and ``chain_steer`` reads it about 120 ms after phase lock, before the first window after the hand-off completes (160 to 180 ms), so it reports 0.
- The chain test's pulse-against-truth tolerance allows for the clock rate over a whole period, so at the 200 ms period of ``chain_long`` it is 85 ns, much looser than at 10 ms.
- The hand-off is well damped, but the locked loop is still the configured third-order PLL, whose complex poles near 2.1 Hz have a damping ratio of about 0.22 (about 0.19 at 35 dB-Hz). A disturbance after lock, such as a phase hit or a Doppler step, still rings for several tenths of a second, and at 35 dB-Hz a ring of 30 degrees or more can lose the lock. No test applies such a step at 35 to 37 dB-Hz.
- The loss rate after a hand-off at 35 to 37 dB-Hz is measured on 20 starts per C/N0 with the C channel model and on 100 to 150 starts with a dump-level model, both outside the test suite (Loop engine, section Hand-off at low C/N0). Losses are too rare there to resolve a rate below about 1%, and the closed-loop tests check 24 channels at 35 to 37 dB-Hz. Three of the four ``loop_weak`` seeds also pass in the Python model with the third-order trial, so only ``loop_weak_seed4``, whose seed was chosen for it, tells the two apart. Lock below 35 dB-Hz is measured only in the dump-level model (34 dB-Hz, one loss in 150 starts).
- The trial's gains are the PLL registers with their products raised by one bit (``PLL_K1``) and two bits (``PLL_K2``), fixed in the design. Gains other than the recommended ones have not been run through a trial at low C/N0.
- At 35 to 37 dB-Hz the time to phase lock varies widely, because the narrow FLL leaves several hertz of frequency noise and a trial that starts too far off fails and returns to the FLL. From starts up to 150 Hz off the C channel model locked in a median of 265 to 290 dumps and at most 619, and ``loop_weak`` on four seeds from dump 93 to 459, against the chapter's 1,000. ``multi_twelve`` asks for 250 ms from warm starts about 19 Hz off, which the 36 dB-Hz channel misses. Lock below 35 dB-Hz has not been measured in the closed loop.
- The return to the wide FLL (review finding C1) was built with a limit of a quarter cycle and in the locked mode as well, where the reviewed proposal had 125 Hz and the narrow and trial modes only. Its rate of returns on the signal at 35 dB-Hz (4e-7 to 2e-6 a dump, which raise ``LOCK_LOST`` from a lock) was computed for Gaussian prompts outside the test suite. Closed-loop runs of the Python model around the C channel model, also outside the test suite, saw no return with four channels at 35 dB-Hz for 6,000 dumps each, and no lock loss with four channels for 20,000 dumps each (Design review, section Carrier replica and carrier mode fixes), which does not resolve such a rate, and no test checks it.
- The pull-in weakens between 400 and 500 Hz. A start 480 Hz off at 38 dB-Hz in ``loop_false_lock`` was driven away from the signal, and so were four of the eight channels of ``loop_alias_step`` (480 to 520 Hz off at 45 dB-Hz) and one of the two channels of ``loop_blank`` brought back near the alias. A channel so driven wanders without signal and is never flagged, so the host must restart it. A channel that loses its signal returns to the wide FLL, where each noise reading moves ``f`` by about 7.7 Hz rms, so after about 1 s without signal it is likely to lie outside the pull-in range when the signal returns. The settle limit, the return limit, their counts and the narrow FLL's half gain are fixed, not registers.
- The C/N0 bound of the loop engine chapter is met at 38 dB-Hz with little margin: the mean lies about 2 dB below the signal since the C/N0 table gives back the carrier table's 0.5 dB (about 2.5 dB before, when ``loop_pullin`` and ``loop_pullin_seed2`` read 3.04 and 3.07 dB below with the two-sample code dither), and single 160 ms estimates spread by about 1 dB. On 1,200 dumps one channel of ``loop_handover_edge`` read 3.2 dB low, so that test and ``loop_pullin`` run 2,000 dumps.
- The second-order trial still loses locks below 35 dB-Hz. At a prompt amplitude of 1.8 times the noise deviation of IP (about 33.5 dB-Hz), 20 of 200 starts 10 to 150 Hz off in the dump-level loop model lost their first lock within 2,000 dumps, most of them within 80 dumps of the declaration with ``f`` 2 to 4 Hz off, where the configured third-order loop takes over. These runs were made outside the test suite (Design review, section Carrier replica and carrier mode fixes).
- The loop engine chapter takes the prompt amplitude at 35 dB-Hz as 1.8 to 2.0 times the noise deviation of IP, but four locked channels closed around the C channel model showed 2.1 to 2.2 times, so the lock-loss rates that the chapter computes at 35 dB-Hz are pessimistic.
- A dump lost to an overrun and a transmit-epoch correction both restart the channel's bit synchronization, which takes at least ``BS_N`` bit edges to find again. The loop engine sees only 8 bits of the transmit-epoch tick, so a gap of a multiple of 16 code periods, or a correction that is a multiple of 256 ticks, is not seen.
- Synthesized alone with twelve channels (``make synth TOP=mw_track_bank``), the tracking bank has 88,763 cells and misses the clock by 0.80 ns at the slow corner, on every channel's NCO path from ``carr_aid_reg`` and ``code_aid_reg`` through the aid add and the phase add into ``carr_step_reg`` and ``carr_phase_reg`` (commit 85bf78a). The whole design meets the clock (``make synth``, +2.17 ns), and so does the bank with two channels, alone before layout (+0.21 ns) and after it (``make pnr``, +0.96 ns). The path has not been given a register stage.
- The reduced layout units are checked only by lint, by the layout and by the proof of each routed netlist against its own reduced RTL. No test runs the bank with two channels or the search with 32 correlators, and the tracking testbench only compiles with ``MW_NCH=2``. ``MW_ACQ_TAP_W`` must be set with ``MW_ACQ_TAPS``, and the decision's tap constants assume 128 correlators, so the whole acquisition cannot be built with fewer.
- A waiting channel compares its start tick with the tick three clocks back plus three, so it takes a used sample as due when the sample's tick lies 0 to 2^47 + 2 ticks after the start tick, where the Tracking bank chapter (section Starts) allows 0 to 2^47 - 1. The three extra values need 2^47 clocks (about 19.9 days) without a used sample after the start tick, and no test reaches them.
- A strobe on an ignored sample marks every running or waiting channel lagged, so ``track_txc_latch`` can no longer see such a strobe clear a channel's correction flag, and ``track_cadence`` compares no latch values taken at samples off the five-clock slots, because those latches are invalid. The dumps at such samples are still compared.
- ``tb_loop`` checks that the status outputs read 0 after a restart by comparing generations, so the case of 16 generation changes without a served dump is checked only at the top level (``chain_gen_alias``). The C bank model still reports the dump and its overrun when a start or an enable clear comes in the clock after the dump's sample, and ``tb_track`` keeps its own pending flag without clearing it at a start. No test reaches either case.
- The solution testbench changes ``ch_gen`` only between solves, in the ``latch_done`` clock or in the clock after it, so a wrap later in a solve is not exercised.
- Two satellites within a few hertz of each other keep their code lag and carrier phase difference, and where that lag meets a large cross-correlation of their codes (-24 dB) the stronger one disturbs the weaker one for as long as it lasts. In an earlier noise run whose placement missed such lags, a 38 dB-Hz channel beside a 50 dB-Hz signal at the same Doppler showed 7.4 degrees of jitter against 3.1 from the formula. The block has no cross-correlation detection, and the noise figure places its channels away from these lags.
- The carrier table offset raises the correlation loss of the replica from 0.471 to 0.505 dB where the phase sweeps the cycle within a dump (a Doppler well above the loop bandwidth), because it gives more of the cycle to the indices near the boundary between two table step pairs, where the mean table vector is shortest. A loop at rest keeps its loss of 0.505 dB. The figures are computed by the table generator and have not been measured in the closed loop.
- The replica dither register shifts one bit a sample, so successive dither values are correlated. A computation of each dump's replica phase from the LFSR sequence gives 0.21 degrees of scatter from dump to dump against 0.15 with independent dither values and the same mean, below 0.04 degrees after the loop, so the register is kept (Loop engine, section Thermal noise). A closed-loop run of the 38, 44 and 50 dB-Hz scenario over its first 10 s, with the C model's dither register stepped 24 times a sample instead, changed the jitter by 5% or less and the code noise by 14% or less at every point (50 dB-Hz at 0.5 Hz: 4.20 against 4.24 degrees), within the scatter of 8 s of data. That C model was a copy for the experiment only.
- Simulation starts from unknown values on the simulator and from random values only under Verilator.
- Under Verilator some random initial states make ``a_frequency_integrator`` of ``mw_loop_filter_chk`` fail at the second clock edge of the run, while ``rst_n`` is still low. ``tb_top_regs`` with ``+verilator+seed+15`` (for example ``+test=reset``) stops there, and seed 16 does not. The test list runs no top-level test on seed 15, and the simulator's runs are not affected.
- The front end's removal of the code bias at zero code Doppler is checked only in the loop engine's closed loop (``loop_bias_band_1``, ``loop_bias_band_5``). At the top level the satellite at 150 Hz in ``multi_twelve`` and ``multi_steer`` has a code Doppler of about 0.1 chip/s and moves about half a sample in a run, where sharp chips would have left it a bias of up to 30.5 ns, but no test checks the code phase of a single channel against truth, only the weighted bias.
- The 250 ms lock bound of ``multi_cn0`` is marginal at 35 dB-Hz. Before the second-order trial the same scenario on seed 10, run outside the test list, left the 35 dB-Hz channel unlocked to the end of the run (2 of 3,070 checks failed), with sharp chips and through the front end alike. It has not been run on seed 10 since.
- Through the 2.0 MHz front end the C/N0 estimate reads about 1 dB lower, because the estimator sees the C/N0 at the correlators. In one ``multi_cn0`` run the single readings lay 1.9 to 3.1 dB below the signal ahead of the front end, and the 38 dB-Hz reading was outside the Loop engine chapter's bound of 3 dB below, which that chapter states for the mean of the estimates. The chapter does not say whether its bound counts the front end's loss, and the mean through the front end has not been measured.
- The chain, multi-satellite and cold tests take their tolerances from the thermal-noise formula at the scenario's C/N0 ahead of the front end, and ``multi_cn0`` compares each reading with that C/N0. Through the 2.0 MHz front end the correlators see about 1.0 dB less, so these bounds assume a signal about 1 dB stronger than the one tracked. The formula counts the quantization loss but not the front end's.
- The code bias is measured with one signal at 65 dB-Hz, where its mean has about 0.2 ns of noise. At 50 dB-Hz the mean over 0.8 s has about 1 ns of noise, too much to resolve the bound. Four signals that all sat at zero code Doppler gave mean code errors of up to 14 ns at 65 dB-Hz in the loop model (from -7.4 to +14.4 ns over four offsets), and under 2.5 ns at 50 and 55 dB-Hz, where noise hides a bias of that size. This was not examined further. Satellites seldom share a code Doppler that small. CI checks the bound at two offsets, and the other six run only in ``make code-bias-figure``.
- The front-end model is a Gaussian filter with zero phase. Group-delay ripple, asymmetry about the IF and the filtering of the noise are not modelled, and no bandwidth other than 2.0 MHz has been run in the closed loop. Because the noise stays white, the correlation loss of about 1.0 dB at 2.0 MHz falls whole on the C/N0 at the correlators. A front end that filtered the noise as well would lose about 0.27 dB at that bandwidth (computed from the C/A spectrum, not run).
- Not exercised in simulation: saturation of ``FIFO_DROPS`` at 2^32 - 1, the 2^48 wrap of T, a host code write and a channel fetch of the same word in one clock, and the worst-case solve of about 1,940 clocks.
- ``mw_dump_fifo_chk.c_push_pop_full`` is reached only by a record longer than 8 words, which the loop engine never sends, so ``fifo_long_records`` drives such records at the unit and no top-level test reaches the point. The Time base and PPS chapter, section Dump FIFO, says that a word finding the FIFO full without a pop is discarded, but not whether the later words of that record are still taken, so the test ends a record after its discarded word.
- A clearing write of ``IRQ_STATUS`` in the clock of its own event is tested only for ``CADENCE``, the one event whose clock the register testbench can place exactly. The other event bits share its logic and are not tested in that clock.
- Under Verilator ``chain_long`` takes about 34 minutes, and ``timing_steps_1s`` and the other chain tests run close to the runner's 600 s limit on a loaded machine.
- The ``pps_one_pulse`` proof holds the pulse width constant.
- ``multi_steer`` bounds the carrier step that the aid leaves from the signal model and the aid words at the tracking bank, and only reports the loop's own frequency error (at most 7.5 Hz). Its channels run at 40 to 50 dB-Hz, so a large steer with a channel near 35 dB-Hz, where a lock can be lost without any steer, is not tested.
- The top-level tests change ``KP`` and ``KI`` only with the pulses placed 1 us before their boundaries, so that the processing that takes the new gains is known. A gain write copied by an edge that falls between an epoch strobe and its solve is not exercised at the top level.
- The mutant table has three survivors. m003 (the reset value of the time base's ``due_reg``) and m027 (the registered code aid carry of the tracking bank) are proved equivalent by eqy (``python3 dv/mutants/prove.py``, outside CI; the proof of m027 takes about 48 minutes). m038 (the reset value of the acquisition front end's carrier phase, which every capture's first sample forces to zero) is waived without a proof, because it is equivalent only at the unit's ports.
