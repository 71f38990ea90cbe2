# Moonwort

Moonwort is the baseband of a GPS L1 C/A timing receiver with a built-in
oscillator disciplining loop, written in Verilog-2005 for IHP SG13G2 at
81.84 MHz. The whole path from the correlators to the pulse is fixed-point
hardware with stated word lengths: tracking channels, a time-shared loop
engine, a time solution against the host's range predictions, a PI
disciplining loop that steers a 20-bit DAC over SPI, and a PPS output placed
on the nearest tick with a posted picosecond correction.

```
                        +--> acquisition (capture RAM) --handover, code reads--+
                        |                                                      v
 s_sample_*  -> timebase --samples, tick, epoch-------------> track bank (12 ch, code RAM)
                  |   ^                                       |  dumps      ^ words
               target | bias, rate                            v             |
                  v   |                                    loop engine -----+--> dump FIFO
 pps <-------- pps    |                                       | lock
                      |                                       v
          SPI <- discipline <--- bias --- time solution <--- latched measurements
                      | aid words to every NCO and to acquisition
 APB3, irq <-> regs (all units' registers, channel windows, code RAM window)
```

## Features

- 12 tracking channels with 32-bit carrier and code NCOs, early, prompt and
  late complex correlators, 1 ms dumps and a per-sample replica dither.
- Steering fed forward to every NCO as global carrier and code aid words,
  the code aid carrying its division remainder.
- A sample off the five-clock slots marks every running or waiting channel lagged and
  keeps it out of the solution until it is restarted, and fails an
  acquisition attempt in progress.
- One loop engine for all channels: FLL-assisted third-order PLL with a
  four-quadrant FLL for a pull-in of 400 Hz and a trial of a wider
  second-order PLL before lock is declared, carrier-aided DLL, lock detector, C/N0 estimator, 20 ms
  bit sync and navigation-bit records to a dump FIFO.
- Time solution with median outlier rejection, weighted bias, single-satellite
  mode and bias continuity across satellite-set changes.
- Disciplining loop with drift estimation, holdover, bumpless gain switching,
  anti-windup at the DAC limits and a measure-only mode.
- PPS with periods from 10 ms to 1 s, cable delay and user offset in signed
  picoseconds, time steps, and the correction posted at least 1 ms before the
  edge.
- Cold-start acquisition: 4 ms captured at 2.046 Msps, 2,046 half-chip phases
  over 21 Doppler bins of 500 Hz with 128 parallel correlators and 4 ms
  noncoherent sums, a peak-to-second-peak test, a verification dwell and a
  handover with the code phase propagated across the search.
- APB3 register interface with a level interrupt. The C register header is
  `sw/mw_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, the shared include `mw_defs.vh`, the shipped file list `mw_gpsdo.f`, bound checkers in `rtl/chk/` |
| `dv/` | reference model (`dv/model/mwmodel`), testbenches (`dv/tb`), DPI-C models (`dv/c`), proofs (`dv/formal`), mutants (`dv/mutants`), scenario files (`dv/tests/cases`) |
| `doc/` | specification: interface and registers, one chapter per unit, design review, known issues |
| `syn/` | constraints and layout settings |
| `sw/` | C register header and its generator |
| `tools/` | commands of the synthesis, layout, simulation and equivalence tools; see `tools/README.rst` |

## Building and testing

The test command, run by CI, is:

```
make lint test elab formal mutants
```

`make lint` runs Verilator and slang on the shipped build, `make test` runs
every self-checking test in `dv/tb/*/tests.list` on the simulator except the
further seeds and long signal outages of the closed-loop tests, which
`make test-long` runs outside CI (`LONG_TESTS` in the `Makefile`),
`make elab` checks the whole design for latches, loops and undriven or
multiply driven nets, `make formal` runs the SymbiYosys proofs and
`make mutants` runs the mutant table. `make coverage`, `make synth` and
`make pnr` run outside CI. Which tool runs each step is listed in
`tools/README.rst`, and the tests in `dv/README.rst`.

The whole design is about 350,000 cells, so `make pnr` lays it out unit by
unit, each under 40,000 cells, from one flow configuration (`syn/config.mk`)
and one constraint file (`syn/mw_gpsdo.sdc`). The units are listed in
`syn/units.mk`. The DAC SPI master, dump FIFO, PPS generator, time base,
registers, loop engine and disciplining loop are taken whole. The time solution
is taken by its modules. The tracking bank is taken by its modules and whole
with two channels (`MW_NCH=2`). The acquisition is taken by its modules at the
size of its small tests (2 code groups, 3 Doppler bins, 1 ms), the search core
and noncoherent store also with 32 correlators (`MW_ACQ_TAPS=32`). The
acquisition's capture RAM and own logic and the time solution's own logic are
not laid out, as `doc/known_issues.rst` explains. `make pnr` also runs
`top_regs_reset` on the whole synthesized netlist from unknown values.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Largest difference of the fixed-point loop from the double-precision model over 20,000 epochs | 0.5 ns | 0.009 ns | `make loop-figure` |
| Time error after 14,400 epochs of holdover at 5e-10 per day of aging, with the drift learned over 20,000 epochs from a cold pull-in | 300 ns | 26.76 ns | `make holdover-figure` |
| Posted correction against the exact residual | 1 ps | within 1 ps at every posting | `make test` (timing tests) |
| Worst setup slack at 81.84 MHz, slow corner, after synthesis | 0 ns or more | +2.17 ns, 351,223 cells (commit 85bf78a) | `make synth` |
| Layout of the 27 units of `syn/units.mk` at 81.84 MHz: nets routed, router design rule violations, worst setup and hold slack at the slow and fast corners, routed netlist against the RTL | every net; none; 0 ns or more; proved equal | 27 of 27 pass: every net routed, no violation, setup +0.96 ns (slow) and +3.17 ns (fast), hold +0.16 ns (slow) and +0.15 ns (fast), all proved (commit 85bf78a) | `make pnr` |
| Top-level test `top_regs_reset` on the whole synthesized netlist, started from unknown values | passes, with every control output known in reset | passes (1,899 checks, commit 85bf78a) | `make pnr` |
| C/N0 read after the first full window after phase lock, whole block | 3 dB below to 1 dB above the signal, 35 to 50 dB-Hz (Loop engine chapter) | through the 2.0 MHz front end, 2.5, 3.1, 2.5, 2.5 and 1.9 dB below at 35, 38, 42, 46 and 50 dB-Hz (one 160 ms reading each; the 38 dB-Hz reading is outside the bound, which the chapter states for the mean, and inside the test's bound for one reading) | `make test` (`multi_cn0`) |
| Acquisition at 38 dB-Hz on the final decision of up to four attempts: signals found within half a chip and one bin; detections in noise-only captures | at least 9 of 10; at most 1 of 10 | 9 of 10; 0 of 10 | `make acq-figure` |
| Line and branch coverage of `rtl/` and the cover points of the test plan, from 117 unit, register and closed-loop tests without the whole-block tests (outside CI, about 30 minutes with two jobs) | 90% of lines and branches, every cover point hit | 99.5% of lines (4,484 of 4,506), 99.1% of branches (1,292 of 1,304); 67 of 70 cover points hit. The other three (`c_w1c_own_clock`, `c_push_pop_full`, `c_search_first_phase`) were hit since by `top_regs_irq`, `fifo_long_records` and `acq_wrap_zero` run alone under the coverage build, not by a new `make coverage` run | `make coverage` |
| Code bias at zero code Doppler through a 2.0 MHz front end, largest mean code error over eight offsets across a sample | 1.562 ns (0.663 of the thermal DLL noise at 50 dB-Hz) | 0.196 ns (16.46 ns rms with sharp chips) | `make code-bias-figure` |
| Phase lock at 35 to 37 dB-Hz after a start up to 150 Hz off, closed loop, 24 channels on four seeds | lock by dump 1,000 and no lock lost over the 2,000 dumps after it (Loop engine chapter) | locked from dump 93 to 459, no lock lost | `make test` (`loop_weak`, `loop_weak_seed4`), `make test-long` (`loop_weak_seed2`, `loop_weak_seed3`) |
| Carrier frequency step left by the steering aid at a 0.2 ppm DAC step, with twelve channels tracking and the time constant switched during the pull-in | within the bound of the Tracking bank chapter (3.84 to 10.60 mHz here), no lock lost | 1.42 mHz, every channel locked at every epoch | `make test` (`multi_steer`) |
| PLL phase jitter against the thermal-noise formula (15 Hz, 1 ms, 2-bit samples), 35 to 50 dB-Hz through a 2.0 MHz front end, 100 s a point | within 20% | 1,500 Hz Doppler: 1.15 to 1.27 times; 0.5 Hz: 1.17 to 1.28 times; the points at 35 and 38 dB-Hz outside (known issue) | `make noise-figure` |
| Pseudorange noise against the thermal-noise formula (1 Hz DLL, one-chip spacing), 35 to 50 dB-Hz through a 2.0 MHz front end, 100 s a point | within 20% | 1,500 Hz Doppler: 0.76 to 1.08 times; 0.5 Hz: 0.77 to 1.03 times; the points at 35 dB-Hz outside (known issue) | `make noise-figure` |

The warm-start chain tests (`make test`, `chain_steer`, `chain_steer_seed5`,
`chain_measure`, `chain_long` and `chain_fifo_full`) close the whole block
around a signal and oscillator model at 50 dB-Hz, with 10 ms periods and one
200 ms run. The signal models pass every chip through a 2.0 MHz front end. The
bias is within 4.5 ns of the true clock bias against a stated tolerance of
14.1 ns, the pulses at 10 ms periods are within 3.8 ns of the true boundaries,
and every posted correction is within 0.5 ps of the exact value.

The cold-start test `cold_basic` loads a code, starts a search while the
steering aid is in force, and follows the handover through lock, the host's
transmit-epoch correction, the solution and the pulses. The multi-satellite
tests (`multi_*`) track up to twelve satellites with one range outlier,
single-satellite takeover on another or the same channel, measure-only mode,
shadow writes in the last millisecond before an edge, a sample outage with
automatic holdover, and a 0.2 ppm steer with a time-constant switch while twelve
channels track, and compare every dump with the C channel model.
`multi_dac_sat` and `multi_signal_loss` check every DAC word, the integrator
and the drift against the fixed-point loop while the DAC is held at its limit
and recovers, and through a holdover after every signal is lost.
`multi_kp_rounding` writes `KP` after each epoch so that the next gain
transition rounds its product with the bias read back on a boundary, and
checks the integrator against the fixed-point loop at every posting. `multi_cn0`
reads each channel's C/N0 after its first full window. `multi_gap` stops the
samples for 87.8 us while four channels track, and `multi_close` sends one
sample a clock after another: every channel is marked lagged and left out of
the solution, the pulses stay within 0.73 ns of truth through the holdover
that follows, and the channels rejoin after the host restarts them.
`chain_gen_alias`, on the default build and on the reduced acquisition build,
brings a locked channel's generation back to the one it locked in after
fifteen enable clears and a start, and checks that the old lock is neither
shown nor measured. `make multi-long` runs the twelve-channel scenario over
100 epochs, outside CI.
`cold_wrap` hands over at chip 1,022, across the code wrap. The closed-loop
pull-in tests (`loop_handover`, `loop_handover_edge`, `loop_pullin` on three
seeds and `loop_false_lock`) start channels up to 400 Hz off at 38 and
50 dB-Hz, and on the alias 500 Hz off, and find no lock off the signal.
`loop_weak` on four seeds starts channels at 35 to 37 dB-Hz up to 150 Hz
off and requires every declared lock to hold.
`multi_twelve` fails and is listed in
`doc/known_issues.rst`, and `make multi-long` fails as `multi_twelve` does:
a 35 or 36 dB-Hz channel is not locked 250 ms after its start, while no lock
is lost.

The noise figure meets its target at 8 of 12 points (`make noise-figure`,
100 s a point). The PLL jitter lies 1.15 to 1.28 times the formula at both
Dopplers, and the losses of the design account for 1.15 to 1.23 of it, so the
points at 35 and 38 dB-Hz miss. At 35 dB-Hz the code noise lies below the
formula, because the DLL's normalized discriminator loses gain in noise. The open items are listed in
`doc/known_issues.rst`.
