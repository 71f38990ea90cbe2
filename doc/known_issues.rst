Known issues
============

Tests that fail, targets not met and features not yet built are listed here, one line each with its reason.

Failing tests
-------------

No test fails.

Features not built
------------------

- Acquisition (cold start) is not built. Its register region is unmapped, the tracking bank's handover and acquisition code-read ports are tied off, and channels start only from a host init record. The acquisition detection targets, the handover aid subtraction of review finding R1 and the verification dwell of R10 are therefore untested.
- The handover's initial transmit-epoch tick (second review, S6) belongs to the acquisition chapter, which is not written.

Targets not measured
--------------------

- PLL jitter and pseudorange noise against the thermal-noise formulas have not been measured. The harness exists (the loop engine closed around the C channel-and-signal model), but no run of 100 s of receiver time per C/N0 point has been made. Review finding V14 predicts that the residual carrier-table error left by the dither puts the PLL jitter about 33% above the formula at 38 dB-Hz near zero Doppler, against the 20% limit.
- Place and route, equivalence of the routed netlist and the gate-level run (``make pnr``) have not been run. ``make synth`` meets the clock at the slow corner.
- Line and branch coverage (``make coverage``) gives no figure yet and is not part of CI: under Verilator on 8 shared cores the five chain tests run past the runner's 600 s limit, and the report refuses to merge without their data. The other 81 tests pass under Verilator.

Open review findings
--------------------

These come from the third review in the design review and have no fix yet.

- V1: an outage within the first drift-learning rest after reset enters holdover from a reference integrator that was never set, so the DAC falls to ``DAC_CENTER``.
- V2: the drift rest lasts a fixed 2^DRIFT_SHIFT epochs and can end while a transition offset is still slewing out, so a second holdover can take up the deliberate ramp (about 1.4 us after 14,400 epochs in the worked case).
- V3: holdover entered from measure-only, or after a gain change, folds the gain in force rather than the steering gain, costing 0.1 to 1.2 us over 14,400 epochs.
- V5: after a negative time step the schedule does not move back, so the pulse train pauses for about the size of the step.
- V6: the pulse width is limited by the period before the edge's copy, so at a change from a long to a short period with a long width the next pulse merges into the current one.
- V7: when the sample stream stops, no epoch is strobed, so the pulse train stops and holdover is never entered.
- V8 and V9: a weight change or a transmit-epoch correction on a used channel is not treated as a set change, so the output bias steps.
- V10: ``CH_CMD.TXCORR`` is stamped with the generation current at the write, so its generation check cannot refuse a correction meant for the satellite tracked before a restart.
- V11: the 4-bit generation wraps after 16 starts and enable clears, so an old prediction can match again.
- V12: ``START`` and ``COMMIT`` in one write with an epoch strobe in the next clock tag the prediction with the old generation.
- V13: the prediction is evaluated at the receiver's tick, so the residual is b (1 - range rate) rather than b, which matters only for a large uncorrected bias in measure-only mode.
- V15: the code dither cannot remove the zero-Doppler code bias of a signal whose chip edges are sharper than a sample; a band-limited front-end model is needed to measure it.

Other weaknesses
----------------

- The holdover figure is measured from a run whose integrator is preset near the oscillator's offset before steering starts. Learned from a cold pull-in instead, the drift estimate was wrong and the same holdover ended 428 ns off.
- A holdover entered during a pull-in that follows no loop event (for example a phase hit on the oscillator) still carries that pull-in into holdover, because the drift rest is not triggered.
- A target is dropped, with no pulse and no interrupt, when the disciplining result arrives more than about three quarters of a period after its epoch.
- ``disc_bias`` and ``stat_bavg`` show a time step up to three clocks after ``tstep_stb``, except at ``disc_done``.
- Every chain run reports a C/N0 of 29.5 to 35.5 dB-Hz for a signal synthesized at 50 dB-Hz. No test checks the C/N0 at the top level and the cause has not been found.
- The chain test's pulse-against-truth tolerance allows for the clock rate over a whole period, so at the 200 ms period of ``chain_long`` it is 85 ns, much looser than at 10 ms.
- The recommended 10 Hz FLL does not hold lock below about 33 dB-Hz with 1 ms dumps, and the C/N0 estimate reads low for weak signals.
- The bit-sync counter counts served dumps, so a dump lost to an overrun shifts bit sync until the channel restarts.
- ``mw_time_solution.v`` and ``mw_discipline.v`` are about 650 lines, a little over the house guide of 600.
- The tracking bank takes two clocks a sample, so it ignores a sample that arrives one clock after a used sample, and an epoch strobe on such a sample marks every channel's latch invalid. The interface specification says such a sample is still used.
- A forward time step within 48 clocks of a start record can delay the start until the channel's code words arrive. A transmit-epoch correction applies at a code epoch only if it was pending two clocks before that sample.
- ``ho_drop_evt`` is one bit for all channels, so the per-channel handover-dropped status bit cannot be set from it. It matters only once acquisition is built.
- The replica dither register shifts one bit a sample, so successive dither values are correlated. Its effect on the noise targets is known only once the noise runs are made.
- Simulation starts from unknown values on the simulator and from random values only under Verilator.
- Not exercised in simulation: saturation of ``FIFO_DROPS`` at 2^32 - 1, the 2^48 wrap of T, a W1C write in the clock of its own event at the top level, a host code write and a channel fetch of the same word in one clock, and the worst-case solve of about 1,940 clocks.
- Under Verilator ``chain_long`` takes about 34 minutes, and ``timing_steps_1s`` and the other chain tests run close to the runner's 600 s limit on a loaded machine.
- The ``pps_one_pulse`` proof holds the pulse width constant.
- The mutant table carries two waivers, the limit. Both are flipped reset values that eqy proves equivalent: m003 of the time base's ``due_reg``, and m027 of the registered code aid carry, which is recomputed in every clock and taken by no channel in the first clock after reset. The proof of m027 takes about 48 minutes, most of it in eqy's partitioning of the twelve channels.
- A channel's handover-dropped status bit never sets, and ``ACQ_DONE`` is never set, until acquisition is built.
