Known issues
============

Tests that fail, targets not met and open findings are listed here, one line each with its reason.

Failing tests
-------------

- ``loop_handover_edge``: starts 250 Hz off sit at the end of the 1 ms FLL discriminator's range, where noise decides the sign, so a start can lock to the alias 500 Hz from the signal (phase lock declared, C/N0 about 6 dB low) or not lock at all, as two of the four did before the closed-loop harness stopped dropping samples. On the present harness all four lock within 0.12 Hz and one C/N0 at 38 dB-Hz reads 3.3 dB low, against the -3 dB bound. The loop engine guarantees a pull-in range of 200 Hz, short of the acquisition's half bin, and a false lock is not flagged.
- ``multi_twelve``: with twelve warm-started channels and the recommended first-order FLL every channel reaches phase lock, but a weak channel raises ``LOCK_LOST`` once early in the run, and the test counts every fault interrupt as a failure. Every other check passes: the range error is rejected at every epoch, the bias is within 0.5 ns of truth and every dump of every channel equals the C bank model. A lock declared early in a pull-in at 35 to 38 dB-Hz can still be lost (see the loop engine's pull-in weakness below). ``make multi-long`` (the same scenario over 100 valid epochs) fails in the same way: the 35 dB-Hz channel is not locked 250 ms after its start, locks about half a second into the run, loses lock 40 ms later and locks again 230 ms after that, and ``LOCK_LOST`` is raised twice. The other 18,506 checks of that run pass, with the bias within 4.4 ns of truth at every one of the 100 epochs and every dump equal to the model.
- ``multi_cn0``: the 35 dB-Hz channel is not in phase lock 250 ms after its warm start and has no full C/N0 window after a lock 450 ms after reset, so its C/N0 is never read. It is the weakness behind ``multi_twelve``. On a first version of the scenario, with six channels, it declared lock after 71 ms and lost it before the first epoch. The four other channels (38, 42, 46 and 50 dB-Hz) read 1.1 to 2.2 dB below their signals, inside the loop engine's bound.

Targets not measured
--------------------

- PLL jitter and pseudorange noise against the thermal-noise formulas have not been measured. The harness exists (the loop engine closed around the C channel-and-signal model), but no run of 100 s of receiver time per C/N0 point has been made. Review finding V14 predicts that the residual carrier-table error left by the dither puts the PLL jitter about 33% above the formula at 38 dB-Hz near zero Doppler, against the 20% limit.
- ``make pnr`` does not lay out the tracking bank's own logic and code RAM, the acquisition's search core, noncoherent store, capture RAM and own logic, or the time solution's own logic. The tracking bank is 85,419 cells with twelve channels, and its channel count (``MW_NCH``) is defined without a guard, so it cannot be set smaller from outside. It is laid out as one channel, the arbiter and the lead-time counter. The search core (41,071 cells) and the noncoherent store (45,650 cells) stay over 40,000 cells even at the smallest acquisition size, because the number of correlators (``MW_ACQ_TAPS``, 128) is fixed in the same way. The time solution (57,398 cells) is laid out as its seven modules. With both defines guarded as the acquisition sizes are, the bank and the search could be taken at reduced sizes.
- The layout stops at the routed netlist. The GDS is not merged, and no DRC or LVS run of the kit's own decks has been made. The design rule count is the router's own check of the final layout.
- ``make coverage`` fails because ``multi_dac_sat`` and ``multi_signal_loss``, which are not in its skip list, run past the runner's 600 s limit under Verilator with coverage, and so does ``multi_cn0``, a listed failing test. The figure (99.5% of lines, 99.1% of branches) therefore holds the other 104 tests, all passing, every ``track_*`` test among them. The run took 31 minutes with two jobs, and coverage is not part of CI.
- The test plan has no cover points, so ``make coverage`` reports line and branch coverage only.

Other weaknesses
----------------

- The acquisition target at 38 dB-Hz is met with little margin. On the model's derivation streams one attempt finds the signal 46% of the time, so four attempts find it with a chance of about 0.91, and ten seeded signals give 9 or more with a chance of about 0.77 (``make acq-thresholds``). ``make acq-figure`` found 9 of 10 on its own seeds.
- A set change whose step is within ``SLEW_LIMIT`` leaves the transition offset at zero, so the output bias jumps, the loop pulls the jump in and the drift rest is not set for it.
- When every signal goes while the samples go on, the channels keep their phase lock until the lock detector gives up, and their measurements of noise enter the solution and steer the loop until then. In ``multi_signal_loss`` that lasted seven epochs (70 ms at 10 ms periods), with the bias up to 0.8 ns off truth. The last of these biases is the one that holdover keeps, so the pulses of that holdover are not checked against truth.
- ``multi_signal_loss`` learns its drift within the run, from a loop with a 1 s time constant that has not settled on the oscillator's ramp and, in its last seven epochs, from measurements of noise. The drift it carries into holdover is -0.6 LSB/ms against a true aging of -10 LSB/ms. The test checks that every holdover word and the ``DRIFT`` register follow the model's drift exactly, not that the drift is accurate. Drift accuracy over a long holdover is measured at the unit level only (``make holdover-figure``).
- ``multi_dac_sat`` holds the word only at ``DAC_MAX``. The low limit (``DISC_STATUS`` bit 2, ``STATUS`` bit 3) is compared with the model at every posting but is never reached at the top level. The recovery is checked against the epoch that the held integrator allows, not against an independent settling time, because over a run this short the noise of the bias (about 0.3 ns) is a large part of the fall (about 1 ns) that ends the clamp.
- ``multi_cn0`` checks one reading per channel against the loop engine's bound widened by three spreads of a single window, while the chapter states the bound for the mean of the estimates.
- A holdover entered during a pull-in that follows no loop event (for example a phase hit on the oscillator) still carries that pull-in into holdover, because the drift rest is not triggered.
- After a negative time step at an edge that fired before its boundary, that epoch stays pending and the next pulse follows one period after it, so the gap can be up to one period longer than after a step at an edge that fired after its boundary (at most about two and a half periods).
- At a change from a long to a short period with large offsets of opposite sign, the next edge can still fall while the pin is high, so the two pulses meet.
- The C/N0 estimator read up to 20 dB low before bit sync, because blocks straddled data transitions, and a window that held the FLL pull-in read 14 to 18 dB low (every chain run reported 29.5 to 35.5 dB-Hz at 50 dB-Hz). The estimator now wipes the data with the prompt's sign and restarts its window at the hand-off, and ``loop_cn0`` checks it from 35 to 50 dB-Hz. No test checks the C/N0 at the top level, and ``chain_steer`` reads it about 120 ms after phase lock, before the first window after the hand-off completes (160 to 180 ms), so it reports 0.
- The chain test's pulse-against-truth tolerance allows for the clock rate over a whole period, so at the 200 ms period of ``chain_long`` it is 85 ns, much looser than at 10 ms.
- At 38 dB-Hz a phase lock declared early after a handover can be lost once and regained (2 of the 12 starts at 38 dB-Hz on three seeds of the ``loop_handover`` scenario, all locked again by dump 700), because the FLL's frequency noise leaves the hand-off several Hz off. Lock below 35 dB-Hz has not been measured with the recommended first-order FLL.
- A dump lost to an overrun and a transmit-epoch correction both restart the channel's bit synchronization, which takes at least ``BS_N`` bit edges to find again. The loop engine sees only 8 bits of the transmit-epoch tick, so a gap of a multiple of 16 code periods, or a correction that is a multiple of 256 ticks, is not seen.
- Synthesized alone, the tracking bank misses the clock by 1.31 ns at the slow corner on the path from ``step_ticks_d2_reg`` through the 48-bit add into a channel's ``start_tick_reg``, while the whole design meets it with 2.05 ns to spare. The path has not been given a register stage, and the bank is not laid out (see above).
- The tracking bank takes two clocks a sample, so it ignores a sample that arrives one clock after a used sample. The specification states it, and such a sample sets ``CADENCE``, but the running channels then lag the signal by one sample until they are restarted, and the first sample after ``CTRL.RUN`` is ignored the same way without ``CADENCE``.
- The loop engine keeps each channel's loop state with the 4-bit generation it was stored with, and shows the lock of that state while the tag equals ``ch_gen``. After a multiple of 16 starts and enable clears with no dump served in between, the old satellite's lock shows again on ``ch_lock`` and the first dump of the new satellite continues the old loop state. A pending dump and a loop update in flight carry the generation in the same way, across one service (239 clocks) or while the dump waits. The time solution clears its tags at a wrap, the loop engine and the tracking bank do not.
- The solution testbench changes ``ch_gen`` only between solves, in the ``latch_done`` clock or in the clock after it, so a wrap later in a solve is not exercised.
- The replica dither register shifts one bit a sample, so successive dither values are correlated. Its effect on the noise targets is known only once the noise runs are made.
- Simulation starts from unknown values on the simulator and from random values only under Verilator.
- Only the C channel-and-signal model and the Python signal model have the front-end filter. The chain and multi-satellite signal models still send chips with sharp edges, so a chain scenario within a few Hz of zero code Doppler would carry a code bias of up to 30.5 ns from the model, not from the design.
- The code bias is measured with one signal at 65 dB-Hz, where its mean has about 0.2 ns of noise. At 50 dB-Hz the mean over 0.8 s has about 1 ns of noise, too much to resolve the bound. Four signals that all sat at zero code Doppler gave mean code errors of up to 14 ns at 65 dB-Hz in the loop model (from -7.4 to +14.4 ns over four offsets), and under 2.5 ns at 50 and 55 dB-Hz, where noise hides a bias of that size. This was not examined further. Satellites seldom share a code Doppler that small. CI checks the bound at two offsets, and the other six run only in ``make code-bias-figure``.
- The front-end model is a Gaussian filter with zero phase. Group-delay ripple, asymmetry about the IF and the filtering of the noise are not modelled, and no bandwidth other than 2.0 MHz has been run in the closed loop.
- Not exercised in simulation: saturation of ``FIFO_DROPS`` at 2^32 - 1, the 2^48 wrap of T, a W1C write in the clock of its own event at the top level, a host code write and a channel fetch of the same word in one clock, and the worst-case solve of about 1,940 clocks.
- Under Verilator ``chain_long`` takes about 34 minutes, and ``timing_steps_1s`` and the other chain tests run close to the runner's 600 s limit on a loaded machine.
- The ``pps_one_pulse`` proof holds the pulse width constant.
- ``multi_steer`` bounds the carrier step that the aid leaves from the signal model and the aid words at the tracking bank, and only reports the loop's own frequency error (at most 7.5 Hz). Its channels run at 40 to 50 dB-Hz, so a large steer with a channel near 35 dB-Hz, where a lock can be lost without any steer, is not tested.
- The top-level tests change ``KP`` and ``KI`` only with the pulses placed 1 us before their boundaries, so that the processing that takes the new gains is known. A gain write copied by an edge that falls between an epoch strobe and its solve is not exercised at the top level.
- The mutant table has three survivors. m003 (the reset value of the time base's ``due_reg``) and m027 (the registered code aid carry of the tracking bank) are proved equivalent by eqy (``python3 dv/mutants/prove.py``, outside CI; the proof of m027 takes about 48 minutes). m038 (the reset value of the acquisition front end's carrier phase, which every capture's first sample forces to zero) is waived without a proof, because it is equivalent only at the unit's ports.
