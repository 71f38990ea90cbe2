Disciplining loop
=================

The disciplining loop (``mw_discipline``) steers the oscillator from the
output bias b of the time solution. It is a proportional-integral loop whose
output u = Kp b + I is in DAC LSBs. It also keeps a filtered bias, a bias rate
for pulse placement and a drift estimate that carries the oscillator through
holdover, and it forms the carrier and code aid words from every DAC word
actually sent. One shared multiply-add datapath and one iterative divider
(``mw_div_iter``, 96-bit numerator) do the epoch arithmetic, one 32-bit limb
per clock. The aid words have their own small multiplier and divider, because
frames are not tied to epochs.

Formats and functions
---------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Bound
   * - b, b_last, b_avg
     - 64-bit two's complement, 32.32 ticks
     - b_avg stays within the range of the b values it was given
   * - I, u, integrator preset
     - 64-bit two's complement, 32.32 DAC LSBs
     - I within [(DAC_MIN - DAC_CENTER) 2^32, (DAC_MAX - DAC_CENTER) 2^32] after every write, u saturated to 64 bits
   * - r (bias rate)
     - 64-bit two's complement, ticks per ms, 48 fractional bits
     - below 2^60 in magnitude, by its input's bound
   * - drift
     - 64-bit two's complement, DAC LSBs per ms, 48 fractional bits
     - clamped to -(2^52 - 1) ... 2^52 - 1 after every update
   * - Kp, Ki (``KP``, ``KI``)
     - bits 31:27 exponent e (0 to 31), bits 26:0 mantissa m (27-bit two's complement), value m 2^-(e+8)
     -
   * - miss count
     - 16-bit unsigned
     - saturates at 65,535
   * - I_ref (reference integrator)
     - 64-bit two's complement, 32.32 DAC LSBs
     - within the integrator bound after every write
   * - Kp_ref, Ki_ref, P_ref (reference gains and period)
     - gain words as Kp and Ki, period in ms
     - reset 0
   * - toffs_last (last transition offset)
     - 64-bit two's complement, 32.32 ticks
     - reset 0
   * - rest count Q
     - 32-bit unsigned
     - at most 2^31, set to 2^DRIFT_SHIFT and counted down
   * - ``AID_GAIN``
     - 32-bit two's complement, carrier NCO word per DAC LSB, 16 fractional bits
     -

Kp is in DAC LSBs per tick and Ki in DAC LSBs per tick per epoch. The
functions used below are

* ``rnd(v, n)``: v / 2^n rounded half away from zero, ``rnd(v, 0) = v``,
* ``sat(v)``: v clamped to -2^63 ... 2^63 - 1,
* ``gmul(g, x) = sat(rnd(m x, e + 8))`` for a gain g = (e, m) and a 32.32
  value x, with the product exact,
* ``rate(d, P) = sign(d) * round(min(|d|, 2^47 - 1) * 2^16 / P)``, the
  magnitude rounded half up (quotient q and remainder e of the division, plus
  one when 2 e >= P), which turns a change per epoch into a change per ms with
  48 fractional bits,
* ``filt(f, x, s) = f + rnd(x - f, s)`` with the difference exact.

The gain format covers the specified time constants. With an oscillator gain
of magnitude G (fractional frequency per DAC LSB), g = G x 81.84e6 ticks per
second per LSB, a time constant tau in seconds, damping zeta and a period P in
seconds, the loop gains are Kp = 2 zeta / (g tau) and Ki = P / (g tau^2). For
G = 1e-12 and zeta = 0.707 this gives Kp from 1.73 (tau = 10,000 s) to 1,728
(tau = 10 s) and Ki from 1.2e-6 (tau = 10,000 s, P = 10 ms) to 122 (tau = 10 s,
P = 1 s). Every one of these keeps at least 20 mantissa bits (for example Kp =
1,728 is e = 7, m = 56,623,104, and Ki = 1.2e-6 is e = 31, m = 671,800). The
sign of the gains must suit the sign of the oscillator's tuning slope, so that
a positive b (a late clock) moves the oscillator to reduce b.

Active values
-------------

In every ``edge_stb`` clock the unit copies ``shd_steer``, ``shd_kp``,
``shd_ki`` and the three filter shifts into a waiting set, and, when
``shd_preset_arm`` is high, ``shd_preset`` with a waiting arm flag and a
``preset_evt`` pulse in that clock. The waiting set becomes active at the start
of the next epoch processing, so the arithmetic of an epoch never sees two sets
of values. A copy made in the ``sol_done`` clock itself waits for the following
processing. A second edge before that processing replaces the waiting values,
except for the preset: its value and arm are replaced only by an edge with
``shd_preset_arm`` high, and an edge without it leaves an armed preset armed
with its value. The mode field is steering (0),
holdover (1) or measure-only (2 and 3). ``DAC_CENTER``, ``DAC_MIN`` and
``DAC_MAX`` are registered, and the integrator bound follows them two clocks
after a change. The other ``cfg_*`` inputs are used as they stand.

Epoch processing
----------------

Processing starts in the ``sol_done`` clock with sol_valid v and b =
``sol_bias``, plus ``D * 2^32`` when ``tstep_stb`` is high in the same clock.
P is ``act_period_ms`` and t is ``sol_toffs``, the transition offset of the
time solution, in that clock. Let h be the holdover state and Kp_eff
the proportional gain in force (both kept from the previous processing, reset
to 0), and let p_v and P_prev be the validity and period of the previous
processing. The steps, in order:

#. **Waiting values.** The waiting set, if any, becomes active.
#. **Automatic holdover.** In steering mode: when v is high the miss count is
   cleared and the automatic flag is cleared. When v is low the miss count
   increases, and the automatic flag is set (with ``holdover_evt``) when
   ``HOLD_N`` is not zero, the increased count is ``HOLD_N`` or more and the flag
   was not set. In the other modes the count and the flag are cleared.
   The new holdover state is h' = (mode is holdover) or the automatic flag.
   Measure-only is q = mode is 2 or 3.
#. **Gain transition.** Kp_eff' is 0 when h' or q, and the active Kp
   otherwise. On holdover entry (h' high, h low),
   ``I = bound(I_ref + gmul(Kp_ref, b_ss))`` with b_ss formed from Ki_ref and
   P_ref (see Holdover entry). Otherwise, when Kp_eff' differs from Kp_eff as
   a 32-bit word, ``I = bound(I + gmul(Kp_eff, b_last) - gmul(Kp_eff',
   b_last))``. The sums are exact before the bound.
#. **Preset.** When a preset is armed, ``I = bound(preset)``, the reference
   is set (below) and the arm clears.

   The rest count Q (32-bit, reset 0) is set to ``2^DRIFT_SHIFT`` when
   Kp_eff' differs from Kp_eff, when a preset was armed, or when v is high and
   t differs from toffs_last. When v is high, toffs_last = t.
#. **Measurement.** When v is high: if p_v is high and P equals P_prev,
   ``r = filt(r, rate(b - b_last, P), RATE_SHIFT)``. ``b_avg =
   filt(b_avg, b, AVG_SHIFT)``, or ``b_avg = b`` at the first valid epoch since
   reset.
#. **Loop.** In steering (not h', not q) with v high, ``inc = gmul(Ki, b)``
   and ``pterm = gmul(Kp, b)``. In holdover (h'), ``inc = rnd(drift * P, 16)``
   and pterm = 0. Otherwise this step and the next are skipped.

   * ``I1 = bound(I + inc)``, ``u = sat(pterm + I1)``,
     ``w = DAC_CENTER + rnd(u, 32)`` as a signed integer.
   * When ``w > DAC_MAX`` and inc > 0, or ``w < DAC_MIN`` and inc < 0, the
     increment is refused: ``I1 = I`` and u and w are formed again with I.
   * In steering, when p_v is high, P equals P_prev and the rest count Q is 0,
     ``drift = clampD(filt(drift, rate(I1 - I, P), DRIFT_SHIFT))``.
   * ``I = I1``, with no further bound. A refused increment therefore leaves I
     exactly as it was, also when the host has moved the limits so that I lies
     outside the new bound.
#. **DAC word.** The word is w clamped: ``DAC_MAX`` when w > ``DAC_MAX``
   (``sat_hi``), else ``DAC_MIN`` when w < ``DAC_MIN`` (``sat_lo``), else w.
   ``sat_evt`` pulses when it was clamped.
#. **Reference integrator.** When step 6 ran in steering and Q is 0, the
   reference is set. Otherwise, while the reference has never been set since
   reset, ``I_ref = I``, and once it has, ``I_ref = bound(I_ref + rnd(drift *
   P, 16))``.

   Setting the reference means ``I_ref = I``, Kp_ref and Ki_ref the active Kp
   and Ki, P_ref = P, and marking the reference set.
#. **Bookkeeping.** When v is high, b_last = b. p_v = v, P_prev = P, h = h',
   Kp_eff = Kp_eff'. When step 6 ran in steering and Q is not 0, Q decreases
   by one.
#. ``disc_done`` pulses, with ``m_dac_valid`` and ``m_dac_word`` in the same
   clock when step 6 ran.

``bound(v)`` is ``(DAC_MAX - DAC_CENTER) 2^32`` when v is above it, else
``(DAC_MIN - DAC_CENTER) 2^32`` when v is below that, else v. ``clampD`` clamps
to the drift bound in the table. Both are applied in the order given, so the
result is defined even when the host sets ``DAC_MIN`` above ``DAC_MAX``.
``disc_done`` comes at most 1,000 clocks after ``sol_done``.

An invalid epoch in steering mode changes neither I nor the drift and sends no
word. Measure-only mode updates b_last, b_avg and r from valid epochs, sends no
word, and leaves I and the drift frozen after its entry transition, so the aid
words hold as well. Holdover updates b_last, b_avg and r from valid
measurements if there are any, advances I by the drift every epoch and sends a
word every epoch. The drift is learned only in steering.

Holdover entry
--------------

A type-2 loop that follows a linear aging holds a steady bias b_ss, and the
integrator then grows by Ki b_ss per epoch. Dropping Kp b_ss at holdover entry
would step the frequency, so it is folded into I. Folding Kp b or Kp b_avg
instead would also fold in any transient that the loop is still removing, for
example the remains of an earlier outage, and turn it into a permanent
frequency error. The steady bias is therefore taken from the learned drift.
It belongs to the loop whose integrator I_ref stands for, so it is formed with
the gains and the period of that loop, b_ss = drift P_ref / Ki_ref, and folded
with Kp_ref:

* Dp = drift P_ref (exact, below 2^62 in magnitude),
* ``b_ss = 0`` when the Ki_ref mantissa m is 0, otherwise
  ``q = floor(|Dp| 2^e / |m|)`` and ``b_ss = s * min(floor((q + 128) / 2^8),
  2^47 - 1)`` with e the Ki_ref exponent and s the product of the signs of Dp
  and m.

The gain in force plays no part. It is 0 in measure-only mode, and after a
gain change the reference still stands for the loop before the change until
the rest has ended, so folding with the gain in force would drop Kp_ref b_ss
from the command (8.2 LSB for a loop settled at tau = 1,000 s, which is 118 ns
over 14,400 epochs at 1e-12 per LSB).

The learned drift must itself be free of such transients. After holdover,
measure-only mode, a gain change or a preset, the loop pulls in whatever phase
error it finds, and during the pull-in the integrator moves by Ki b for reasons
that have nothing to do with aging. A drift filter that took those increments
would carry them into the next holdover, where a drift error of the size of
the aging slope costs hundreds of ns over 14,400 epochs. Every such
event therefore sets the rest count Q to ``2^DRIFT_SHIFT`` (Preset step), and
the drift is learned only while Q is 0. Q counts down once for each epoch in
which the loop ran in steering, so the drift rests for one time constant of its
own filter after the event.

The transition offset of the time solution is such an event as well. While it
slews out at ``SLEW_LIMIT``, b ramps by design and the loop follows the ramp
with a deliberate frequency offset (0.1 ns per epoch is 100 LSB at the usual
oscillator gain). Every valid epoch whose t differs from the previous valid
epoch's therefore sets Q again, so the rest ends one drift time constant after
the offset has stopped moving, whether it reached zero or, with a zero
``SLEW_LIMIT``, stays. A jump of b, from a set change with an offset within
``SLEW_LIMIT``, is not recognised.

The integrator itself carries the same transient: during a pull-in it holds
Ki times the sum of the bias so far, a deliberate frequency offset that the
loop would take back later. Holdover therefore starts from the reference
integrator I_ref instead of I. I_ref equals I in every steering epoch in which
the drift is learned, and in every other epoch (resting, invalid, measure-only
or holdover) it runs on by the drift, as a settled integrator would. Until the
reference has been set for the first time after reset, by a preset or where
the drift is first learned, there is no settled integrator to run on and the
drift is 0, so I_ref follows I. A holdover entered before the first rest has
ended then keeps the integrator of the pull-in instead of falling to
``DAC_CENTER``. At
holdover entry I is set to I_ref plus the folded Kp b_ss, which is the command
a settled loop would give, whatever pull-in was in progress.

Holdover is left bumplessly by the transition rule with b_last, the last bias
before the exit epoch. The time solution treats the first valid epoch
after holdover entry as a set change with no common satellite, so b stays
continuous across the outage.

Time steps
----------

A time step of D ticks (``tstep_stb``) adds ``D * 2^32`` to b_last and b_avg,
and to b of a processing that has started. A step during a processing is summed
and added when the processing ends, so the arithmetic of an epoch works on one
time scale. r, the drift, I, I_ref and b_ss are rates or DAC values and are not
corrected.

``disc_bias`` and ``stat_bavg`` show b_last and b_avg as the last processing
left them, corrected for every step since. They change only in the
``disc_done`` clock and in the clock after ``tstep_stb``, which adds D to their
integer part, so a step during a processing is shown at once although the
processing takes it only at its end. The kept values themselves take a step
one clock later, because the step is registered before it is added. To keep
``disc_done`` exact, the last step of a processing waits while a step is in
its own clock or in one of the two clocks before, so ``disc_done`` never comes
in the three clocks after a step and ``disc_bias`` then includes every step
before the ``disc_done`` clock. A step in the ``disc_done`` clock itself is
left to the time base, like a step after it.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Port
     - Value
   * - ``disc_bias``
     - b_last, corrected for steps, updated at ``disc_done`` and in the clock after every step
   * - ``disc_rate``
     - r, or 0 while in holdover
   * - ``holdover``
     - h, changes at ``disc_done``
   * - ``stat_integ``, ``stat_drift``
     - I, drift
   * - ``stat_bavg``
     - b_avg, corrected for steps, updated as ``disc_bias``
   * - ``stat_dac_word``
     - ``spi_frame_word`` of the last frame started
   * - ``sat_hi``, ``sat_lo``
     - clamp flags of the last word formed
   * - ``sat_evt``, ``holdover_evt``
     - one-clock pulses with ``disc_done``
   * - ``preset_evt``
     - one-clock pulse in the ``edge_stb`` clock that takes an armed preset

Aid words
---------

In the ``spi_frame_start`` clock the unit takes ``spi_frame_word`` (W) and
computes

* ``carr = clamp32(rnd(AID_GAIN * (W - AID_REF), 16))``, with the difference a
  signed 21-bit value, the product exact and the result clamped to
  -2^31 ... 2^31 - 1,
* ``code_aid = floor(carr / 1540)`` and ``code_aid_rem = carr - 1540 code_aid``,
  so the remainder is 0 to 1539 for either sign. A negative carr is divided as
  |carr| = 1540 q + e, giving -q and 0 when e is 0, else -q - 1 and 1540 - e.

The words are ready 45 clocks after ``spi_frame_start``, inside the shortest
frame. ``aid_valid`` is high in the ``spi_frame_done`` clock, and ``carr_aid``,
``code_aid`` and ``code_aid_rem`` show the new words in that clock and hold
them until the next ``aid_valid``. The aid after reset is 0 with remainder 0.
Because no word is sent in measure-only mode, the aid then stays as it is.
