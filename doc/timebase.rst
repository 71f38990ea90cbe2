Time base and PPS
=================

The time base (``mw_timebase``) frames the samples, counts ticks, schedules
the epoch boundaries and computes the target of each pulse. The PPS generator
(``mw_pps``) places the edge on the tick nearest that target, posts the edge
tick and its picosecond correction, and drives the pin. The DAC SPI master
(``mw_dac_spi``) and the dump FIFO (``mw_dump_fifo``) are described at the end
of this chapter.

``mw_timebase`` only connects the three modules that hold the time base:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mw_timebase_count``
     - sample framing, cadence check, tick counter
   * - ``mw_timebase_sched``
     - active copies of the shadow registers, start check, boundaries, epoch strobe
   * - ``mw_timebase_target``
     - kept loop outputs, target formation and its lateness check

Clocks are counted as in the rest of the specification. Clock c is the clock
in which a registered value is visible. A strobe "in clock c" is high during
clock c only. Numbers in the formulas below are integers, and "floor" rounds
toward minus infinity. Signed quantities are two's complement.

Samples, tick counter and cadence
---------------------------------

``smp_valid`` and ``smp_data`` are ``s_sample_valid`` and ``s_sample_data``
delayed by one clock. Reset clears ``smp_valid``.

The tick counter T is 48 bits wide and is cleared by reset. In every clock
T(c+1) = T(c) + 1, modulo 2^48, except in a clock with ``tstep_stb``, where
T(c+1) = T(c) + 1 + D with D the sign-extended step. ``tick`` is T(c).

A sample is checked in its ``smp_valid`` clock. It is a cadence error when the
previous ``smp_valid`` was not exactly five clocks earlier. The first sample
after reset, and the first sample in or after the clock of ``run_req``, is
never an error. ``cadence_evt`` is high in the ``smp_valid`` clock of the
offending sample. The sample is used as usual.

Start of the schedule
---------------------

``run_req`` is a one-clock strobe from the ``CTRL.RUN`` write. It is ignored
while the schedule runs or while an earlier request is being checked. For a
request in clock R:

* ``START`` (``start_tick``) and T(R) are taken in clock R, and the shadow
  period, cable delay, user offset and width are copied to their active copies
  in clock R, whatever the outcome of the check.
* The difference START - T(R) is read as a signed 48-bit number. When it is
  less than 81,840 (1 ms), ``run_err_evt`` is high in clock R + 2 and
  nothing else happens.
* Otherwise ``running`` is high from clock R + 3 on, and the first boundary
  is T(0) = START. The schedule runs until reset, and a later ``run_req``
  has no effect.

START may lie any distance ahead up to 2^47 - 1 ticks. The first boundary is
never moved back, so epoch 0 is the epoch of T(0) = START however far ahead
it lies.

There is no pulse 0. Pulse k belongs to boundary k, and the first pulse is
pulse 1. The schedule treats the start as if edge 0 had fired, so the target of
pulse 1 is formed once epoch 0 has been disciplined.

Boundaries and epochs
---------------------

The boundaries follow T(k+1) = T(k) + P, with P = 81,840 P_ms ticks and P_ms
the active period in ms. The period used for T(k+1) is the one active after
edge k, that is after the copy at edge k (for T(1), the period copied at
``run_req``). A new period therefore takes effect at the boundary after the
edge at which it is copied, and the same P_ms is used for the offset and clamp
of pulse k+1.

``epoch_stb`` is high with ``smp_valid`` of the first sample whose tick is
at or after the pending boundary T(k). When no sample has come by the clock
whose tick is T(k) + 8,184 (0.1 ms), ``epoch_stb`` is high in that clock
together with ``epoch_empty``, and the epoch is a no-sample epoch. A sample in
that clock itself gives an ordinary epoch. Epochs, and with them pulses, go on
from T while the samples stop. The tracking bank sees no sample in the clock
of a no-sample epoch, so every channel's latch is invalid, as at a strobe on
an unused sample, and the time solution finds no usable measurement in it.
The registers show a no-sample epoch in ``TB_STATUS`` bit 17. ``epoch_count`` counts every strobe since reset,
no-sample epochs included (32 bits, wrapping).

The next boundary is computed once both epoch k has been strobed (or skipped,
see Time step) and edge k has fired. The time base checks the pending boundary
in every clock c in which epoch k was strobed or skipped before clock c, edge
k fired before clock c, and no boundary is settled yet. The clock right after
an edge with a time step is excluded, because it is used for the check of
Time step. The check passes when the pending boundary minus T(c) is at least

    THR = 20,460 P_ms + 82,096 ticks,

that is a quarter period, 1 ms and 256 ticks of margin for the computation and
posting latency. On the first check the pending boundary is T(k) itself, which
has passed unless a negative time step moved it ahead of T, so it is normally
advanced. While the check fails the boundary is advanced by P, one boundary
per clock. While the pending boundary is at least THR + P ahead, it is moved
back by P instead, one boundary per clock. The boundary that is settled is
therefore the first one at least THR ahead. Only a negative time step can put
a boundary under check that far ahead. An armed epoch that has not been
strobed yet can be moved back only after a negative time step at its edge,
and only by the period with which it was armed (see Time step). A period
copied at the edge of an armed epoch therefore never moves that epoch, and
takes effect at the boundary after it. A boundary that is advanced over
without an epoch strobe is skipped: it gives no epoch and no pulse. In normal operation the
only advance is the one from T(k) to T(k+1). Skips follow a time step, a
period change from a long to a short period, and a target dropped for
lateness. When the check passes and no move back is due, the boundary is
settled and its epoch strobe is armed.

Picosecond conversion
---------------------

Cable delay ``CABLE_PS`` and user offset ``USER_PS`` are 32-bit signed ps. A
tick is exactly 12,500,000 / 1,023 ps (12,218.963831867 ps). Each is converted
to ticks with 48 fractional bits as

    d = floor(ps x K_T / 2^16),   K_T = 1,509,681,534,992,390 (0x5_5D0C_1F9E_0006),

where K_T is 2^64 x 1,023 / 12,500,000 rounded to the nearest integer (51
bits). The conversion error is below 5e-7 ps over the whole input range. The
conversion uses the cable delay and user offset active when the target is
formed, so a value copied at edge k applies to pulse k+1.

Offset and target
-----------------

The disciplining loop delivers ``disc_bias`` (b, 32.32 ticks), ``disc_rate``
(r, ticks per ms with 48 fractional bits) and ``disc_holdover`` with
``disc_done``. The time base keeps the latest of each. At a time step it adds
D to the integer part of its kept bias, wrapping in 32 integer bits, before
any later target uses it. A ``disc_done`` in the clock of ``tstep_stb`` is
taken as formed before the step, so its bias is also corrected by D. A
``disc_done`` in a later clock is taken as already corrected.

The offset for pulse k+1 is computed in units of 2^-48 tick, without overflow,
as

    offset = b x 2^16 + rP - d_cable + d_user,

with rP = r x P_ms, or rP = 0 when the kept holdover flag is set. The offset
is then clamped to a quarter period, Q = 20,460 P_ms ticks: an offset above
Q x 2^48 becomes Q x 2^48 and an offset below -Q x 2^48 becomes -Q x 2^48.
``clamp_evt`` is high with ``m_target_valid`` when the offset was clamped.

The target is the 96-bit sum (boundary x 2^48 + offset) modulo 2^96.
``m_target_tick`` is its upper 48 bits and ``m_target_frac`` its lower 48
bits.

Target formation
~~~~~~~~~~~~~~~~

Formation of the target of pulse k+1 starts in clock S, the first clock in
which all of the following hold:

* edge k has fired (``edge_stb`` in an earlier clock, or the start),
* boundary k+1 is settled (from the clock after its passing check),
* epoch k is solved: a ``disc_done`` has arrived in an earlier clock since
  the previous formation started, or epoch k was skipped by a time step. A
  ``disc_done`` in clock S itself counts for the next formation. Only a
  ``disc_done`` in a clock where ``running`` is high counts, so the target of
  pulse 1 always waits for a ``disc_done`` after the start. Every
  ``disc_done`` updates the kept bias, rate and holdover flag.

The operands (kept bias, rate and holdover flag, active period, cable delay
and user offset, and the settled boundary) are taken in clock S.
``m_target_valid`` is high in clock S + 128, unless the target is dropped.

A target is dropped when its edge tick (defined under Edge placement) minus
T(S + 128) is less than 128. A dropped target gives no ``m_target_valid``,
no pulse, and instead ``drop_evt`` is high in clock S + 128. It sets the
``PPS_LATE`` interrupt. The time base then acts as if the edge had fired in
clock S + 128, without a shadow copy or a time step, so the schedule goes on
with the next boundary and the pin stays low for the dropped pulse. This
happens only when ``disc_done`` comes later than about three quarters of a
period after its epoch.

Edge placement and correction
-----------------------------

``mw_pps`` takes a target in clock V (``s_target_valid``). With ``frac`` the
48-bit fraction and ``tick`` the integer part:

* the edge tick is tick + 1 when frac >= 2^47 and tick otherwise (modulo
  2^48), so the edge is the tick nearest the target and a tie (frac exactly
  2^47) goes to the later tick,
* the correction is frac read as a signed 48-bit number, in units of 2^-48
  tick, so edge x 2^48 + correction equals the target exactly and
  -2^47 <= correction < 2^47,
* the correction in ps is corr x K_PS / 2^66 rounded to the nearest integer,
  half away from zero, with K_PS = 3,203,128,055 (0xBEEB_DAF7), 2^18 x
  12,500,000 / 1,023 rounded to the nearest integer (32 bits). The error
  before rounding is below 5e-7 ps, and the result fits the 16-bit
  ``corr_ps``.

In clock V + 64 the PPS posts: ``corr_evt`` is high, and ``corr_ps`` and
``edge_tick`` take the new values, which they hold until the next posting.
``late_evt`` is high in the same clock when the edge tick minus T(V + 64),
read as a signed 48-bit number, is less than 81,840. The posting interrupt is
``PPS_POSTED`` and the late one ``PPS_LATE``. A late edge is still placed.
A target that arrives while the PPS is computing or waiting for an edge is
ignored. The time base never sends one.

Edge and pin
------------

``edge_stb`` and the rising edge of ``pps`` are in the clock whose T equals
the posted edge tick. Once posted, an edge is never moved or cancelled, and
each posting gives exactly one edge. ``pps_count`` counts edges since reset
(32 bits, wrapping).

``pps`` stays high for W consecutive clocks starting with the edge clock,
where W is ``act_width`` with 0 taken as 1, as seen in the edge clock (before
the copy at that edge), limited to half the period copied at that edge
(40,920 P_ms ticks). That period sets the boundary of the next pulse, so a
change from a long to a short period cuts the pulse at the edge where it is
copied. A time step at the edge changes T but not the number of clocks. If an
edge falls while ``pps`` is still high, ``pps`` stays high and the count
restarts at the new edge. This can still happen at a change to a shorter
period when the offsets of the two pulses are large and of opposite sign.

Shadow registers at the edge
----------------------------

In the clock of ``edge_stb`` the time base copies the shadow period, cable
delay, user offset and width to the active copies, which are visible from the
next clock. The step and its arm bit are used from the shadow registers in the
edge clock itself. A write that completes in the edge clock reaches the
shadow register one clock later, so it belongs to the following edge. The
target of pulse k+1, formed after edge k, therefore uses the values copied at
edge k, and the correction already posted for pulse k stays true.
``act_period_ms`` and ``act_width`` show the active copies.

Time step
---------

A step is armed when ``shd_step_arm`` is high in an edge clock. In that
clock ``tstep_stb`` and ``step_evt`` are high, ``tstep_ticks`` is the shadow
step D (32-bit signed ticks), and T(c+1) = T(c) + 1 + D. The boundaries keep
their tick values, so relative to T each of them moves by -D. The kept bias is
corrected by D as described under Offset and target.

The step is followed by the settling check of the schedule:

* When epoch k was strobed in or before the edge clock, the check from T(k)
  runs as usual from clock e + 2, now against the stepped T. After a forward
  step it skips every boundary less than THR ahead. After a negative step that
  leaves T(k) at least THR + P ahead, it moves the boundary back from T(k)
  until it is less than THR + P ahead.
* When epoch k has not been strobed by the edge clock (a negative offset, or
  an edge between T(k) and its strobe), the pending boundary T(k) is checked
  in the clock after the edge (clock e + 1) against the stepped T. No epoch
  strobe is given in that clock. If T(k) is less than THR ahead, with THR of
  the period copied at edge k, it is skipped. Epoch k then counts as solved,
  and the target of the next pulse is formed from the kept bias (that of epoch
  k-1, corrected by D), the kept rate and the kept holdover flag. The skip
  only marks epoch k and disarms its strobe: the pending boundary is still
  T(k), and the ordinary check starts in clock e + 2 from T(k), so its first
  check advances to T(k+1) as after any epoch. Boundary k+1 is therefore
  settled in clock e + 4 at the earliest. If T(k) is at least THR ahead, epoch
  k stays pending and is strobed in the new time scale. From clock e + 2 its
  boundary is moved back by the period with which epoch k was armed, one
  boundary per clock, while it is at least THR + P ahead, with THR and P of
  that period.

A step larger than the period skips or moves back as many boundaries as
needed, one per clock, so the next target is never in the past, the pulse
train never stops, and after a negative step it does not pause for the size
of the step. The disciplining loop and the time solution correct their own stored
biases at ``tstep_stb``.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Clocks
   * - ``s_sample_valid``
     - ``smp_valid``
     - 1
   * - ``run_req`` in clock R
     - ``run_err_evt``, or ``running`` high
     - R + 2, or from R + 3
   * - formation start S
     - ``m_target_valid`` and ``clamp_evt``, or ``drop_evt``
     - S + 128
   * - boundary T(k) without a sample
     - ``epoch_stb`` and ``epoch_empty``
     - the clock whose tick is T(k) + 8,184
   * - ``s_target_valid`` in clock V
     - ``corr_evt``, ``late_evt``, new ``corr_ps`` and ``edge_tick``
     - V + 64
   * - ``edge_stb``
     - ``tstep_stb``, ``step_evt``
     - same clock
   * - ``edge_stb``
     - ``act_period_ms``, ``act_width`` updated
     - 1

DAC SPI master
--------------

The frame is the one of the interface specification: SPI mode 0, 24 bits
most significant bit first, the 4-bit command followed by the 20-bit DAC word.
With h = ``cfg_div`` (0 taken as 1) and the frame starting in clock s:

.. list-table::
   :header-rows: 1

   * - Clocks
     - ``m_spi_cs_n``
     - ``m_spi_sclk``
     - ``m_spi_mosi``
   * - s + 1 to s + h
     - low
     - low
     - bit 23
   * - s + 1 + h + 2hj to s + 2h(j + 1), j = 0 to 23
     - low
     - high
     - bit 23 - j
   * - s + 1 + 2h(j + 1) to s + h(2j + 3), j = 0 to 22
     - low
     - low
     - bit 22 - j
   * - s + 1 + 48h to s + 49h
     - low
     - low
     - bit 0
   * - s + 1 + 49h to s + 50h
     - high
     - low
     - low

Bit 23 to 20 of the frame hold the command, bits 19 to 0 the word. The DAC
samples ``m_spi_mosi`` at each rising edge of ``m_spi_sclk``. ``frame_done``
is high in clock s + 1 + 49h, the first clock with ``m_spi_cs_n`` high again.
The next frame can start in clock s + 50h at the earliest, so ``m_spi_cs_n``
is high for at least h clocks between frames. ``cfg_div`` and ``cfg_cmd`` are
taken at the frame start and hold for the whole frame.

A word given with ``s_dac_valid`` in clock c is written to a one-deep pending
register at the end of clock c, replacing any word already pending. A frame
starts in the first clock in which the pending register is full and the
master is either idle or in the last clock of a gap (clock s + 50h of the
previous frame). In that clock ``frame_start`` is high, ``frame_word`` shows
the pending word (and holds it until the next frame start) and the pending
register empties, unless a new word arrives in that same clock and becomes
the pending word. A word that arrives while the master is idle therefore
starts its frame one clock later. ``busy`` is high while a word is
pending or a frame or its gap is in progress. After reset ``m_spi_cs_n`` is
high and ``m_spi_sclk`` and ``m_spi_mosi`` are low.

Dump FIFO
---------

The dump FIFO holds up to 256 words of 32 bits in a 256 x 32 two-port RAM
with first-word-fall-through output. ``level`` is the number of words held.
``s_pop_data`` is the oldest word whenever ``level`` is nonzero, and 0
otherwise, and ``s_pop_empty`` is high when ``level`` is zero. A word pushed
in clock c is counted in ``level`` and, if it is then the oldest, readable
from clock c + 1. ``s_pop`` in clock c removes the word shown in clock c. A
pop of an empty FIFO does nothing. A push and a pop in one clock both take
place.

Words arrive with ``s_rec_valid``, and ``s_rec_first`` marks the first word of
a record of at most 8 words. A record is accepted or dropped whole, at its
first word. With F = 256 - ``level`` the free words in that clock and p = 1
when the same clock pops a word (0 otherwise), the record is accepted when
F + p >= 8 and dropped otherwise. The remaining words of a dropped record, and
words without a first word since reset, are discarded. For a drop whose
first word arrives in clock c, ``drop_evt`` is high in clock c + 1, and
``drop_count`` shows one more from clock c + 1, saturating at 2^32 - 1.
Because a record holds at most 8 words, an accepted record always fits, and a
word that would still find the FIFO full without a pop is discarded and never
overwrites a held word.

``avail_evt`` is high in clock c + 1 when ``level`` in clock c is at or
above the threshold (``cfg_thresh``, with 0 taken as 1) of clock c, and
``level`` in clock c - 1 was below the threshold of clock c - 1. Lowering the
threshold from above ``level`` to ``level`` or below therefore raises
``avail_evt`` without a push. ``level``, ``drop_count`` and the events are
registered and clear at reset. The RAM contents are not reset, and a word is
read only after it has been written.

Checks and proofs
-----------------

Bound checkers (one per unit) assert the handshakes and invariants in
simulation: one edge per posting and at most one pulse per period, the pin
width, posting at least 1 ms before the edge unless ``late_evt`` is high,
the step and schedule rules, FIFO level bounds (never above 256, never a pop
of a word not held), and the SPI frame shape.

Two SymbiYosys proofs repeat the central properties as immediate assertions:

.. list-table::
   :header-rows: 1

   * - Proof
     - Harness
     - Property
     - Depth
   * - ``pps_one_pulse``
     - ``mw_pps`` with a 10 ms period, a constant free width, a free tick
       counter that may jump in the clock of an edge, and free targets
     - an edge only after a posting and at the posted tick, no second posting
       before that edge, the posted edge fires when T reaches it, the pin rises
       only at an edge and stays high for exactly the limited width
     - unbounded (k-induction, depth 4)
   * - ``edge_target``
     - ``mw_timebase`` with ``mw_pps``, every input free
     - every target sent finds the PPS idle, and at every posting the edge tick
       x 2^48 plus the internal correction equals the target sent, modulo
       2^96
     - unbounded (k-induction, depth 3)

Both harnesses also assert the internal invariants that make the induction
step hold (for example, that the tick before the edge is one less than the
posted edge tick while an edge is armed). They run with ``sby -f`` in their
own directories under ``dv/formal``.
