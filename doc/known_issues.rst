Known issues
============

Tests that fail, targets not met and open findings are listed here, one line each with its reason.

Failing tests
-------------

- ``loop_handover_edge``: of four starts 250 Hz off, one at 50 dB-Hz locks to the alias 500 Hz from the signal (phase lock declared, C/N0 about 6 dB low) and one at 38 dB-Hz never locks, because the 1 ms FLL discriminator's range ends at 250 Hz and noise decides the sign there. The loop engine guarantees a pull-in range of 200 Hz, short of the acquisition's half bin, and a false lock is not flagged.
- ``multi_twelve``: with twelve warm-started channels and the recommended first-order FLL every channel reaches phase lock, but a weak channel raises ``LOCK_LOST`` once early in the run, and the test counts every fault interrupt as a failure. Every other check passes: the range error is rejected at every epoch, the bias is within 0.5 ns of truth and every dump of every channel equals the C bank model. A lock declared early in a pull-in at 35 to 38 dB-Hz can still be lost (see the loop engine's pull-in weakness below).

Targets not met
---------------

- PLL jitter near zero Doppler (``make noise-figure``): at 0.5 Hz the jitter is 1.70 to 5.61 times the thermal-noise formula from 35 to 50 dB-Hz (4.21 degrees at 50 dB-Hz against 0.75), far outside the 20% limit, because the PLL follows the carrier table's bias (review finding V14). The 35 dB-Hz channel at 0.5 Hz was also unlocked for 241 dumps after the first 2 s.
- PLL jitter at 1,500 Hz (``make noise-figure``): 1.24 and 1.22 times the thermal-noise formula at 35 and 38 dB-Hz, outside the 20% limit, and 1.13 to 1.19 times from 41 to 50 dB-Hz. The two-dump update delay widens the configured 15 Hz loop to 16.5 Hz and the replica loses 0.47 dB, which together account for about 11%.
- Pseudorange noise (``make noise-figure``): at 1,500 Hz it is 0.81 times the formula at 35 dB-Hz, 1.28 times at 41 dB-Hz and 1.22 times at 47 dB-Hz, outside the 20% limit, and 0.98 to 1.13 times at 38, 44 and 50 dB-Hz. At 0.5 Hz it is 1.31 to 4.68 times the formula against the truth, because the signal model's sharp chip edges leave the code phase within a sample unobservable (review finding V15), and 0.74 to 1.62 times against the sample grid. The low-Doppler code figure needs the band-limited signal model.

Targets not measured
--------------------

- Place and route, equivalence of the routed netlist and the gate-level run (``make pnr``) have not been run. ``make synth`` meets the clock at the slow corner.
- Line and branch coverage (``make coverage``) gives no figure yet and is not part of CI: under Verilator on 8 shared cores the five chain tests run past the runner's 600 s limit, and the report refuses to merge without their data. The other 81 tests pass under Verilator.

Open review findings
--------------------

These come from the third review in the design review and have no fix yet.

- V10: ``CH_CMD.TXCORR`` is stamped with the generation current at the write, so its generation check cannot refuse a correction meant for the satellite tracked before a restart.
- V11: the 4-bit generation wraps after 16 starts and enable clears, so an old prediction can match again.
- V12: ``START`` and ``COMMIT`` in one write with an epoch strobe in the next clock tag the prediction with the old generation.
- V14: the carrier table's vectors lie 4.07 degrees off their step centres, so the mean replica leads or lags the NCO by up to 4.1 degrees with the NCO phase. Near zero Doppler every sample of a dump sees the same offset and the PLL follows it (``make noise-figure``, above). Offsetting the table index by the inverse of this bias, a constant function of the NCO phase bits 29:20, would leave 0.05 degrees rms without a correlation loss. It is not built, so the RTL, the C model and the Python model still carry the bias.
- V15: the code dither cannot remove the zero-Doppler code bias of a signal whose chip edges are sharper than a sample; a band-limited front-end model is needed to measure it.

Other weaknesses
----------------

- The acquisition target at 38 dB-Hz is met with little margin. On the model's derivation streams one attempt finds the signal 46% of the time, so four attempts find it with a chance of about 0.91, and ten seeded signals give 9 or more with a chance of about 0.77 (``make acq-thresholds``). ``make acq-figure`` found 9 of 10 on its own seeds.
- A set change whose step is within ``SLEW_LIMIT`` leaves the transition offset at zero, so the output bias jumps, the loop pulls the jump in and the drift rest is not set for it.
- A holdover entered during a pull-in that follows no loop event (for example a phase hit on the oscillator) still carries that pull-in into holdover, because the drift rest is not triggered.
- After a negative time step at an edge that fired before its boundary, that epoch stays pending and the next pulse follows one period after it, so the gap can be up to one period longer than after a step at an edge that fired after its boundary (at most about two and a half periods).
- At a change from a long to a short period with large offsets of opposite sign, the next edge can still fall while the pin is high, so the two pulses meet.
- ``disc_bias`` and ``stat_bavg`` show a time step up to three clocks after ``tstep_stb``, except at ``disc_done``.
- The C/N0 estimator read up to 20 dB low before bit sync, because blocks straddled data transitions, and a window that held the FLL pull-in read 14 to 18 dB low (every chain run reported 29.5 to 35.5 dB-Hz at 50 dB-Hz). The estimator now wipes the data with the prompt's sign and restarts its window at the hand-off, and ``loop_cn0`` checks it from 35 to 50 dB-Hz. No test checks the C/N0 at the top level, and ``chain_steer`` reads it about 120 ms after phase lock, before the first window after the hand-off completes (160 to 180 ms), so it reports 0.
- The chain test's pulse-against-truth tolerance allows for the clock rate over a whole period, so at the 200 ms period of ``chain_long`` it is 85 ns, much looser than at 10 ms.
- At 38 dB-Hz a phase lock declared early after a handover can be lost once and regained (2 of the 12 starts at 38 dB-Hz on three seeds of the ``loop_handover`` scenario, all locked again by dump 700), because the FLL's frequency noise leaves the hand-off several Hz off. Lock below 35 dB-Hz has not been measured with the recommended first-order FLL.
- A dump lost to an overrun and a transmit-epoch correction both restart the channel's bit synchronization, which takes at least ``BS_N`` bit edges to find again. The loop engine sees only 8 bits of the transmit-epoch tick, so a gap of a multiple of 16 code periods, or a correction that is a multiple of 256 ticks, is not seen.
- ``mw_time_solution.v`` and ``mw_discipline.v`` are about 680 lines, over the house guide of 600.
- The tracking bank takes two clocks a sample, so it ignores a sample that arrives one clock after a used sample, and an epoch strobe on such a sample marks every channel's latch invalid. The interface specification says such a sample is still used.
- A transmit-epoch correction applies at a code epoch only if it was pending two clocks before that sample.
- The replica dither register shifts one bit a sample, so successive dither values are correlated. A computation of each dump's replica phase from the LFSR sequence gives 0.21 degrees of scatter from dump to dump against 0.15 with independent dither values and the same mean, below 0.04 degrees after the loop, so the register is kept (Loop engine, section Thermal noise). No closed-loop run with decorrelated dither values was made.
- Simulation starts from unknown values on the simulator and from random values only under Verilator.
- Not exercised in simulation: saturation of ``FIFO_DROPS`` at 2^32 - 1, the 2^48 wrap of T, a W1C write in the clock of its own event at the top level, a host code write and a channel fetch of the same word in one clock, and the worst-case solve of about 1,940 clocks.
- Under Verilator ``chain_long`` takes about 34 minutes, and ``timing_steps_1s`` and the other chain tests run close to the runner's 600 s limit on a loaded machine.
- The ``pps_one_pulse`` proof holds the pulse width constant.
- The mutant table has three survivors. m003 (the reset value of the time base's ``due_reg``) and m027 (the registered code aid carry of the tracking bank) are proved equivalent by eqy (``python3 dv/mutants/prove.py``, outside CI; the proof of m027 takes about 48 minutes). m038 (the reset value of the acquisition front end's carrier phase, which every capture's first sample forces to zero) is waived without a proof, because it is equivalent only at the unit's ports.
