Time solution
=============

The time solution (``mw_time_solution``) turns the channel latches of one
epoch and the host's range predictions into one receiver-clock bias. It reads
the twelve latches one by one, forms a pseudorange and a residual for each
usable channel, removes outliers with a median test, takes the weighted mean of
the remaining residuals as the raw bias, and keeps the output bias continuous
when the set of satellites changes. One shared multiply-add datapath and one
iterative divider (``mw_div_iter``) do all the arithmetic, one 32-bit limb per
clock. The values kept from the last valid epoch, the mode copies, the holdover
mark and the result registers are held in ``mw_sol_keep``, beside the
sequencer in ``mw_time_solution``.

Every value below is a 64-bit two's complement number with 32 integer and 32
fractional bits in ticks (32.32) unless a width is given. "Wrapped" means
taken modulo 2^64 and read as signed. The rounding function used throughout is

* ``rnd(v, n)`` = ``floor((v + 2^(n-1)) / 2^n)`` for v >= 0 and
  ``-floor((-v + 2^(n-1)) / 2^n)`` for v < 0, that is v / 2^n rounded half away
  from zero, with ``rnd(v, 0) = v``.

Prediction sets
---------------

Each channel has a staging set and an active set, both in flops. The host
writes the staging set through ``s_pred_wr`` (field ``s_pred_field`` of channel
``s_pred_ch``) and reads it back on ``s_pred_rdata``, a combinational mux of
``s_pred_rd_ch`` and ``s_pred_rd_field``.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Format
   * - c0
     - 64
     - 32.32 ticks
   * - c1
     - 32
     - two's complement, LSB 2^-48 tick per tick
   * - c2
     - 32
     - two's complement, LSB 2^-80 tick per tick squared
   * - t_ref
     - 48
     - tick
   * - active generation
     - 4
     - ``ch_gen`` of the channel in the clock of the copy
   * - active valid
     - 1
     - set by a copy, cleared by a wrap of ``ch_gen``

``s_pred_commit`` marks channel ``s_pred_commit_ch`` for a copy. The copy
is made in the ``latch_done`` clock of the first epoch whose ``epoch_stb``
clock (the clock before ``latch_done``) comes two clocks or more after the
clock of the commit. A commit in the clock before ``epoch_stb``, in the
``epoch_stb`` clock or in the ``latch_done`` clock therefore waits for the next
epoch. The tracking bank shows a start three clocks after its record, so a
``START`` written together with the ``COMMIT`` has advanced ``ch_gen`` by the
time of the copy. The copy takes the staging set as it stands in that clock and
tags it with the channel's current ``ch_gen``. ``pred_committed[c]`` is high
while channel c's active set is valid and its tag equals ``ch_gen[c]``. A
restart or an enable clear of the channel advances ``ch_gen`` and so retires
the active set, which keeps a reused channel from being compared with the
previous satellite's range.

The generation has 4 bits, so after 16 advances an old tag would match again.
The solution therefore takes ``ch_gen[c]`` lower than in the clock before as a
wrap. A wrap clears the channel's active valid flag, unless a copy for the
channel is made in that clock, and marks its kept residual as stale (see
Set-change continuity).

Measurement read
----------------

The solve of an epoch starts in the ``latch_done`` clock. ``meas_tick`` is
taken as T_s, the tick of the epoch sample. The solution then selects
channels 0 to 11 in order on ``m_meas_sel`` and takes channel c's values,
with its ``ch_enable``, ``ch_lock``, ``ch_gen`` and ``ch_weight``, one clock
after it selects c, in clock L + 2 + 3c + 55m, with L the ``latch_done``
clock and m the number of channels below c that were measured. The residual
of a measured channel (55 clocks) is formed before the next channel is
selected. Channel 11 is read as late as clock L + 640, so an enable clear,
start, lock change or weight write that late can still count for the epoch.

Among the latch values, ``m_meas_txc`` is high when a transmit-epoch
correction (``CH_CMD.TXCORR``) was applied to the channel after its previous
epoch latch, up to and including this one. The tracking bank keeps the flag
with the latch and clears it at each epoch latch. The solution takes it
whatever the other flags of the channel are and keeps it, per channel, until
the end of the next valid epoch (see Set-change continuity).

Channel c is *measured* when all of these hold:

* ``ch_enable[c]`` and ``ch_lock[c]`` are high,
* ``m_meas_valid`` is high and ``m_meas_gen`` equals ``ch_gen[c]``,
* the active set is valid and its generation tag equals ``m_meas_gen``.

A measured channel is *eligible* when its weight is nonzero and, in
single-satellite mode, c equals the active ``SINGLE_CH``. The active copies of
``MODE.SINGLE`` and ``MODE.SINGLE_CH`` (``shd_single``, ``shd_single_ch``) are
taken in every ``edge_stb`` clock, and a solve uses the copies as they stand
at its ``latch_done`` clock. An edge in that clock counts for the next
epoch. Single-satellite mode needs no other rule.
The count is then one, the median test does not run, and the weighted mean of
one residual is that residual.

Pseudorange and residual
------------------------

For a measured channel with chip index K, chip fraction F and transmit-epoch
tick X:

#. The integer part is ``N = (T_s - X - 80 K) mod 2^32``, and the pseudorange
   is ``pr = N * 2^32 - 80 F``, wrapped. Only the low 32 bits of the tick
   difference matter, because a pseudorange is far below 2^31 ticks.
#. ``dt = (T_p - t_ref) mod 2^48`` read as signed and clamped to
   -2^31 ... 2^31 - 1, where ``T_p = (T_s - floor((praw + 2^31) / 2^32)) mod
   2^48`` is the tick of the epoch less the kept raw bias praw (see Set-change
   continuity), rounded half up to whole ticks.
#. ``m2 = c2 * dt`` (exact, LSB 2^-80 tick per tick).
#. ``c1e = c1 + rnd(m2, 32)`` (exact, at most 34 bits, LSB 2^-48 tick per
   tick).
#. ``m1 = c1e * dt`` (exact, fits in 64 bits).
#. ``rho = c0 + rnd(m1, 16)``, wrapped.
#. The residual is ``r = pr - rho``, wrapped.

This is the quadratic c0 + c1 dt + c2 dt^2 in Horner form. Rounding c2 dt to
2^-48 tick per tick costs at most 2^-18 tick (0.05 ps) at the largest dt.

The prediction is a range at a true time, and the receiver's tick runs ahead
of true time by the bias. Evaluated at T_s, the residual would be b (1 - range
rate) rather than b, which grows with an uncorrected bias (25 ns after ten
days in measure-only mode). The kept raw bias of the last valid epoch stands
for the bias of this one. It is 0 until the first valid epoch since reset, so
the first epoch still carries the error once.

Median test
-----------

Let n be the number of eligible channels. When n >= 3 and ``MEDIAN_THRESH``
(``cfg_median_thresh``) is not zero, the eligible residuals are ranked by
signed value. The median m is the middle value for odd n. For even n it is
``rnd(a + b, 1)``, with a and b the two middle values and the sum exact. A
channel is rejected when ``|r - m| > MEDIAN_THRESH * 2^16`` (the threshold has
16 fractional bits, the difference is exact). A value exactly at the threshold
is kept. With fewer than three eligible channels, or a zero threshold, nothing
is rejected. The ranking is done by counting, for each eligible channel, the
eligible channels with a smaller residual, so ties need no rule.

The used set U is the eligible channels that were not rejected. The epoch is
valid when U is not empty. Note that with an even count the two middle values
themselves can lie farther than the threshold from their mean, so every
channel can be rejected.

Weighted bias
-------------

For a set S of channels with weights w (16-bit unsigned) and residuals r, the
weighted mean is

* ``A = sum(w * r)`` (exact, signed, below 2^84),
* ``W = sum(w)`` (below 2^20),
* ``q = floor(|A| / W)`` and ``e = |A| - q W``,
* ``mean(S)`` is q, plus one when ``2 e >= W``, with the sign of A applied.

The quotient comes from ``mw_div_iter`` with an 84-bit numerator and a 20-bit
denominator, which the bounds on A and W allow, so the magnitude is rounded half up and the result is rounded half
away from zero. The raw bias of the epoch is ``raw = mean(U)`` with the
current weights.

Set-change continuity
---------------------

The solution keeps, from the last valid epoch, each channel's residual
``p[c]``, used flag ``pu[c]``, generation ``pg[c]`` (the ``m_meas_gen`` it
was measured with) and weight ``pw[c]``, and that epoch's raw bias ``praw``.
Invalid epochs leave all of them unchanged, so after an outage the last valid
epoch stands in for epoch k-1. A flag records whether any valid epoch has been
solved since reset. A per-channel corrected flag ``pc[c]`` is set by every
``m_meas_txc`` read for the channel and cleared at the end of every valid
epoch, so a correction latched during an outage still counts at the next valid
epoch. A per-channel wrap flag ``px[c]`` is set by every wrap of ``ch_gen[c]``.
At the end of a valid epoch it takes the wraps seen from that epoch's
``latch_done`` clock on, so a wrap during the solve still counts at the next
valid epoch.

At a valid epoch k the old set is O = {c : pu[c]} and the common set is
C = {c in U and in O : pg[c] equals the channel's ``m_meas_gen`` at k and
pc[c] and px[c] are clear}. A channel whose generation changed is therefore
treated as newly added, which covers a channel reused for another satellite,
also after 16 restarts, and so is a channel whose transmit-epoch tick was
corrected, because its residual moved by the correction. The set has changed when C differs from U or from O, or when
the weight at k of a channel in C differs from its pw[c]. A new weight moves
the weighted mean with no change of satellites, and the step below then
carries that move into the transition offset. The step is

* 0 when the set has not changed,
* ``(raw - mean_k(C)) + (mean_p(C) - praw)`` when the set has changed and C is
  not empty, where ``mean_k(C)`` uses the residuals of epoch k and
  ``mean_p(C)`` the kept residuals p, both with the weights of epoch k,
* ``raw - praw`` when C is empty,

all wrapped. The transition offset is then

* ``toffs = 0`` at the first valid epoch since reset, whatever the step,
  because no earlier raw bias exists and the initial clock error must appear
  in the output,
* otherwise ``x = sat(toffs + step)``, the exact sum saturated to
  -2^63 ... 2^63 - 1, and ``toffs = slew(x)``.

``slew(x)`` moves x towards zero by ``L = SLEW_LIMIT * 2^16``: it is x - L when
x > L, x + L when x < -L and 0 otherwise. A zero ``SLEW_LIMIT`` keeps the
offset forever. The offset also decays at epochs without a set change. The
output bias is ``b = raw - toffs``, wrapped.

The first valid epoch after the loop entered holdover is a set change with C
empty. The solution sets a mark in every clock where ``holdover`` is high and
was low in the clock before. A valid epoch that starts (``latch_done``) with
the mark set uses C empty and clears the mark at its end.

At the end of a valid epoch, p, pu, pg, pw and praw take the values of epoch k
(``p[c] = 0`` for a channel not measured, pw[c] the weight sampled at k for
every channel), every pc[c] clears and px[c] is updated as stated above.

Time steps
----------

A time step moves T by D ticks in the ``tstep_stb`` clock. Every residual and
raw bias formed on the old time scale and used later is corrected by adding
``D * 2^32``, wrapped. In the solution these are:

* the kept residuals p and ``praw``, for every step after the epoch they come
  from was latched, including a step in its ``sol_done`` clock,
* the results of an epoch whose ``epoch_stb`` clock is at or before the step
  and whose ``sol_done`` comes after it (the epoch being solved).

The epoch being solved is computed entirely on its own time scale. The kept
values it reads are corrected only by steps before its ``epoch_stb`` clock.
The sum of the steps from its ``epoch_stb`` clock up to the clock before
``sol_done`` is added at the end to ``sol_raw_bias``, ``sol_bias``, the
per-channel residuals that are reported and the values kept for the next
epoch. A step in the ``sol_done`` clock itself is left to the units that use
the result, in the same way as a step after it. The transition offset is a
difference and is never corrected.

Results
-------

``sol_done`` is high for one clock once per ``latch_done``, valid or not, at
most 2,000 clocks after it. The steps are registered before they are summed,
so the last step of a solve waits while a step is in its own clock or in one of
the two clocks before. ``sol_done`` therefore never comes in the three clocks
after a step. The ports hold until the next ``sol_done``.

.. list-table::
   :header-rows: 1

   * - Port
     - Value
   * - ``sol_valid``
     - U not empty
   * - ``sol_raw_bias``
     - raw, corrected for steps during the solve; held at an invalid epoch
   * - ``sol_bias``
     - b, corrected likewise; held at an invalid epoch
   * - ``sol_toffs``
     - toffs; held at an invalid epoch
   * - ``sol_used``, ``sol_count``
     - U and its size; zero at an invalid epoch
   * - ``sol_tick``
     - T_s
   * - ``res_rd_data``
     - residual of channel ``res_rd_ch`` at the last epoch, 0 if not measured
   * - ``res_rd_status``
     - bit 0 used, bit 1 measured, bit 2 rejected by the median test

``res_rd_data`` and ``res_rd_status`` are combinational. They change while an
epoch is solved and are consistent from ``sol_done`` until the next
``latch_done``. A ``latch_done`` must not arrive while a solve is running,
which cannot happen with periods of 10 ms or more. The unit ignores such a
``latch_done`` and its bound checker reports it as an input error.

Order within an epoch
---------------------

#. Apply waiting commits, take T_s, clear the step sum of the epoch, form T_p.
#. Read the twelve channels, form the residuals of measured channels.
#. Median test, used set, count.
#. ``mean(U)``, then ``mean_k(C)`` and ``mean_p(C)`` when C is needed.
#. Step, transition offset, output bias.
#. Add the step sum of the epoch, update the kept values, raise ``sol_done``.
