Tracking bank
=============

The tracking bank (``mw_track_bank``) holds twelve channels
(``mw_track_channel``), the code RAM with its read arbiter, the global code
aid remainder accumulator, the dump and measurement read muxes and the start
logic. Each channel keeps its whole state in its own flops and processes a
sample in two clocks, the clock of its ``smp_valid`` and the next. A sample
that arrives in the clock right after a used sample is not used at all, by
any channel or by the global accumulator. Every used sample is processed
alike whatever its spacing, but the NCOs advance once per used sample, so a
channel follows the signal only while the bank uses exactly one sample in
every five-clock slot. Any other spacing of the used samples, and any ignored
sample, marks every running or waiting channel lagged, and a lagged channel is kept out
of the time solution until it is restarted (see Missed samples).

Numbers below are unsigned unless stated otherwise. Additions on the NCOs are
modulo the width of their result. "Clock s" is the clock in which
``smp_valid`` is high for the used sample in question.

Channel state
-------------

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - P
     - 32
     - carrier phase fraction, cycles times 2^32
   * - C
     - 32
     - carrier cycle count
   * - F
     - 32
     - code chip fraction, chips times 2^32
   * - K
     - 10
     - chip index, 0 to 1022
   * - X
     - 48
     - transmit-epoch tick, the transmit time of chip 0 of the current code period in ticks
   * - WC, WK
     - 32, 32
     - carrier and code words in force, aid excluded
   * - R
     - 31
     - dither LFSR
   * - IE, QE, IP, QP, IL, QL
     - 18 each
     - correlator sums, two's complement
   * - pending words
     - 32, 32 and a valid flag
     - next carrier and code words from the loop engine
   * - pending correction
     - 32 and a valid flag
     - signed transmit-epoch correction
   * - generation G
     - 4
     - advanced at every accepted start and every enable clear, modulo 16
   * - epoch count
     - 2
     - code epochs since the start, saturating at 2
   * - first flag
     - 1
     - set at a start, cleared at the first dump
   * - mode
     - 2
     - idle, waiting for the start tick, or running
   * - lagged flag
     - 1
     - set when the samples leave the five-clock cadence while the channel runs or waits, or at a late start sample (see Missed samples)

A channel processes a used sample when ``ch_enable`` is high for it in clock s
and it is running, or it is waiting and the start condition of Starts holds
(the start sample). Idle and waiting channels change no NCO, LFSR or sum.

Order of operations in a sample
-------------------------------

For each processed sample the channel does the following, in this order. Every
step reads the state as it stood before the sample unless the step says
otherwise.

1. The replica is formed from P, F, K, the code window and R.
2. The six products are added to the sums.
3. If ``epoch_stb`` is high in clock s, the epoch latch takes P, C, F, K and X.
   The latch is valid unless the lagged flag is set or this sample sets it.
4. The carrier NCO, the code NCO and R advance.
5. If the code NCO wrapped from chip 1022 to chip 0 (a code epoch), the sums
   including this sample are dumped with the X of the period just ended, the
   sums clear, X advances, pending words are loaded and the deadline is
   checked.
6. If the sample is off the cadence, or it is a late start sample, the lagged
   flag is set (see Missed samples).

The replica of a sample therefore uses the phases before that sample's
advance. The global accumulator advances once for every used sample, whether
or not any channel runs.

Carrier NCO
-----------

The carrier increment is

    INC_C = (WC + carr_aid) mod 2^32

with ``carr_aid`` read as 32 bits. The 64-bit value C times 2^32 plus P
advances by INC_C at each processed sample, modulo 2^64. That is, P becomes
(P + INC_C) mod 2^32 and C advances by one when P + INC_C is at least 2^32.
A start sets P and C to zero.

Code NCO and the aid remainder
------------------------------

The bank holds one global accumulator A (11 bits, reset to 0 by ``rst_n`` and
by nothing else). For every used sample it computes, with R_A the
``code_aid_rem`` in force for that sample (see Aids):

    S = A + R_A, a = 1 if S >= 1540 else 0, A becomes (S - 1540 a) mod 2^11.

The carry a of that clock is shared by every channel that processes the
sample. The code increment is

    INC_K = (WK + code_aid + a) mod 2^32

and F becomes (F + INC_K) mod 2^32. When F + INC_K is at least 2^32 the chip
index advances: K becomes K + 1, or 0 when K is 1022. The advance from 1022 to
0 is the code epoch. A code period is therefore 1023 chips of 2^32 fraction
units, and at most one chip advance happens in a sample.

At each code epoch X advances by 81,840, plus a pending correction as
Transmit-epoch correction states, modulo 2^48.

Replica and dither
------------------

Each channel has a 31-bit Fibonacci LFSR R with the polynomial
x^31 + x^28 + 1. One step computes b = R[30] xor R[27] and sets R to
{R[29:0], b}. A start sets R to the channel's seed, 0x4D57_0000 + 0x1111
(c + 1) for channel c (channel 0 is 0x4D57_1111, channel 11 is 0x4D57_CCCC).
R steps once per processed sample, after the replica has used it. The carrier
dither is DC = R[7:0], applied as the odd value 2 DC - 255 (from -255 to
+255). The code dither is DK = R[23:16], applied as 4 DK - 510 (from -510 to
+510 in steps of 4). Both are centred on zero. The carrier table alone would
still leave the mean replica ahead of or behind the NCO, which the table
offset corrects (see Carrier table offset).
The dither values are whole units of the phase bits they are added to, so
comparing the truncated phase plus the dither with a boundary gives the same
result as comparing the full phase plus the dither, and truncation adds no
offset either. Over the LFSR period every value of DC and DK occurs 2^23
times except zero, which occurs once less, so the remaining mean offset is
below 2^-22 of a unit of those phase bits.

The carrier table index is

    j = ((P[31:20] + o + 2 DC - 255) mod 4096) >> 9

with o the table offset of the phase (see Carrier table offset), so the
dither is added in units of 2^20 and spans one table step (2^29), half a
step either side. The table is

.. list-table::
   :header-rows: 1

   * - j
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - sin
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

The code position of the prompt replica is dithered over two samples:

    v = F[31:19] + 4 DK - 510 (a signed value), h = floor(v / 4096)

so the dither is added in units of 2^19 of the chip fraction, in steps of
2^21, and spans 2^29 (two samples at the nominal code rate), one sample either
side. v lies from -510 to 8,701, so h is -1, 0, 1 or 2. The replica chips, as
offsets from K, are:

.. list-table::
   :header-rows: 1

   * - h
     - early
     - prompt
     - late
   * - -1
     - K
     - K - 1
     - K - 1
   * - 0
     - K
     - K
     - K - 1
   * - 1
     - K + 1
     - K
     - K
   * - 2
     - K + 1
     - K + 1
     - K

Early leads prompt by half a chip and late lags it by half a chip. Chip
numbers are taken modulo 1023, so K - 1 at K = 0 is chip 1022 and K + 1 at
K = 1022 is chip 0. The three chips K - 1, K and K + 1 form the window held
in the channel.

Chip n of channel c is bit (n mod 32) of code RAM word 32 c + (n >> 5). A bit
of 0 is the chip value +1 and a bit of 1 is -1. Bit 31 of word 31 is never
used.

Averaged over the dither, each replica is the code smoothed by a box two
samples (1/8 chip) wide. The width is chosen for the image of the signal.
The samples are real and the IF is a quarter of the sample rate, so after the
carrier wipe-off the image lies at half the sample rate and changes sign from
one sample to the next. A chip is 16 samples, so at zero code Doppler every
chip edge falls at the same sample parity, and the image's part of the
band-limited signal edge against the replica edge adds up over every
transition of the period. A box of two samples has a null at half the sample
rate, so early and late get equal image terms and the early-minus-late
envelope cancels them. With a box of one sample early and late get image
terms of opposite sign, which turn at twice the Doppler, and near zero Doppler
the 1 Hz DLL passes them.

The wider box costs little correlation. Through the 2.0 MHz front end the
prompt correlation falls from 0.8908 to 0.8879 (0.028 dB), and with sharp
chips from 0.9844 to 0.9687 (0.139 dB). Both figures are computed by the
generator of ``track_code_dither`` from the code's autocorrelation. That test
takes the mean replica of one channel over all 256 code dither values at 270
fixed code phases, among them the first and last chips, and checks it against
the box computed from the code within 1/256, the weight of one dither value.

Carrier table offset
--------------------

The table vectors lie 4.07 degrees off the middles of their 45-degree steps
((2, 1) is at 26.57 degrees in the step centred on 22.5 degrees). With the
dither spanning one step, the replica averaged over the dither would lead or
lag the NCO by up to 4.1 degrees (2.53 degrees rms), as a function of the NCO
phase within a quarter cycle. At an IF of a quarter of the sample rate and a
low Doppler every sample of a dump sees the same error, and the PLL follows
it. The offset o moves the table index so that the mean replica meets the
NCO phase.

The offset is a constant function of P[29:20] in units of 2^-12 cycle. For
every phase position p (P[31:20]), o(p) is the whole number that brings the
angle of the mean table vector at index p + o, over the 256 dither values,
closest to p + 1/2 units, the middle of the position. A tie takes the smaller
magnitude. The table turns by 90 degrees every two steps, so o repeats every
1,024 positions, and o(1023 - p) = -o(p). It is therefore stored as 512
magnitudes M from 0 to 46, indexed by P[28:20]:

    o = -M[P[28:20]] when P[29] is 0, o = M[511 - P[28:20]] when P[29] is 1

M is generated with its figures by ``rtl/gen/mw_carr_offset.py``, which
writes the same table for the RTL and for both channel models and fails when
a figure misses its bound. The error of the mean replica is taken at every
NCO phase, so it includes the change of the phase within a position, which
the index does not see.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Without offset
     - With offset
     - Bound
   * - largest mean replica error
     - 4.153 degrees
     - 0.155 degrees
     - 0.16 degrees
   * - rms mean replica error over the cycle
     - 2.528 degrees
     - 0.059 degrees
     - 0.06 degrees
   * - rms error at the middles of the positions
     - 2.528 degrees
     - 0.053 degrees
     - 0.055 degrees
   * - correlation loss, loop at rest
     - 0.505 dB
     - 0.505 dB
     - no increase
   * - correlation loss, phase spread evenly over the cycle
     - 0.471 dB
     - 0.505 dB
     -

A loop at rest holds the NCO where the mean replica meets the signal, so it
correlates with the same table mix with or without the offset, and its loss
does not change. Where the phase sweeps the cycle within a dump (a Doppler
well above the loop bandwidth), the offset gives more of the cycle to the
indices near the boundary between two step pairs, where the mean vector is
shortest (2.0 against 2.24 in the middle of a step), and the loss grows by
0.034 dB.

The channel registers P[31:20] + o - 255 in the clock after every change of
P, which keeps the lookup off the path into the products. Samples are at
least two clocks apart, so the register always holds the value for the phase
that the next sample uses. The test ``track_carrier_offset`` checks the
register of the RTL against a floating-point mean of the table vectors at
more than 12,000 phases, which reach every position.

Code bias at zero code Doppler
------------------------------

At zero code Doppler a chip lasts exactly 16 samples, so every sample lies the
same fraction u of a sample after a chip edge, and u does not change. With chip
edges sharper than a sample the samples are the same for every u within one
sample, and no replica position or dither can recover it. The DLL then holds
the code (0.5 - u) samples from the truth, up to 30.5 ns either way. A real
front end band-limits the signal ahead of the sampler, so the samples next to
an edge take values that depend on u, and the dither, which spreads the replica
edge evenly over two samples, lets the discriminator use them.

Every signal model used for verification (the C channel-and-signal model, the
chain and multi-satellite signal models and the Python signal model) has a
front-end filter as a scenario setting. The chain, multi-satellite and
cold-start scenarios use it at 2.0 MHz unless their case sets another bandwidth
(0 gives sharp chips). The closed-loop scenarios of the loop engine have it off
unless they set a bandwidth, so they keep their sample streams. The filter is a
Gaussian lowpass acting on the code and data waveform about the carrier, with a
two-sided -3 dB bandwidth W of 2.0 MHz and an impulse response of standard
deviation sqrt(ln 2) / (pi W), 132.5 ns or 2.17 samples. It acts in continuous
time, before sampling, and has zero phase, so the truth is not delayed. A filter
on the samples themselves cannot restore u and was seen to leave the bias
unchanged. Each sample takes the chip before, the chip itself and the chip after,
weighted by the step response at the two edges of its chip, with the data bit of
each chip's own code period. Edges a chip or more away weigh less than 1e-12 and
are left out. The noise stays white, which keeps its power and the meaning of the
quantizer threshold, and does not move the mean of the discriminator.

The step response 0.5 (1 + erf(x)) is evaluated from cubic Hermite pieces of
1/512 in x over |x| < 6, built from erf and its derivative, which stay within
1e-13 of erf. The C models share one implementation, and the Python model builds
the same pieces, so the C and Python models agree to the bit on a band-limited
code. The loop generator checks this on every run that uses the filter.

A sharp replica correlates with the filtered code at 1 - 4 d sigma / sqrt(2 pi)
of the full amplitude, with d code transitions a chip and sigma the filter's
standard deviation in chips (0.1355 at 2.0 MHz). A C/A code has about half a
transition a chip, which gives about 0.89, a loss of about 1.0 dB. The replica
averaged over the dither correlates at 0.8879 (see Replica and dither). The C/N0 of
a scenario is that of the signal ahead of the filter, and because the noise is
not filtered the whole loss falls on the C/N0 at the correlators.

The bound on the bias comes from the requirement that pseudorange noise lie
within 20% of the thermal-noise formula. A bias that changes with u adds to that
noise as the satellite's code phase moves across the sample grid, so it may
reach sqrt(1.2^2 - 1) = 0.663 times the formula at each u. The formula is that
of a coherent early-minus-late DLL (1 Hz, one chip between early and late, 1 ms,
0.55 dB quantization loss). At 50 dB-Hz, the strongest signal in the project's
runs and the C/N0 where the bound is tightest, it gives 2.355 ns, so the bound is
1.562 ns.

The bias is measured with the loop engine RTL closed around the C model, with
the recommended settings. One signal is tracked at a time, started on the truth
with a code word of exactly 2^28 and a carrier Doppler between 300 and 3,000 Hz
in magnitude. The code error is the replica code phase against the signal's
truth at each dump, and the bias at u is its mean from 0.4 s to 1.2 s. The runs
are at 65 dB-Hz, where that mean has a noise of about 0.2 ns. Several signals
that all sit still on the sample grid are avoided, because their
cross-correlations and quantizer products then stay still too. With four such
signals at 65 dB-Hz the loop model showed mean errors of up to 14 ns.

.. list-table::
   :header-rows: 1

   * - u (sample)
     - Mean code error, 2.0 MHz front end
     - Mean code error, sharp chips
   * - 0.0625
     - 0.066 ns
     - 25.27 ns
   * - 0.1875
     - 0.093 ns
     - 18.11 ns
   * - 0.3125
     - 0.076 ns
     - 10.93 ns
   * - 0.4375
     - 0.186 ns
     - 3.73 ns
   * - 0.5625
     - 0.186 ns
     - -3.41 ns
   * - 0.6875
     - 0.190 ns
     - -10.65 ns
   * - 0.8125
     - 0.166 ns
     - -17.80 ns
   * - 0.9375
     - 0.196 ns
     - -24.98 ns

With the front end the dither removes the bias. The largest mean error over the
eight offsets is 0.196 ns (0.154 ns rms), well within the bound of 1.562 ns.
With sharp chips the errors lie close to (0.5 - u) samples, 16.46 ns rms, far
beyond it. Both columns come from ``make code-bias-figure``, whose runs share
one PRN, channel and carrier Doppler. The tests ``loop_bias_band_1`` and
``loop_bias_band_5`` check the bound at u = 3/16 and u = 11/16 in CI.

Correlators and dumps
---------------------

The sample value x is +1, +3, -1 or -3 (``smp_data`` bit 1 is the sign, bit 0
the magnitude). With the table values at j and the chip values e, p and l:

    IE += x cos e, QE += -x sin e, IP += x cos p, QP += -x sin p,
    IL += x cos l, QL += -x sin l

Each sum is 18-bit two's complement and wraps modulo 2^18 (a nominal period
of 16,368 samples cannot overflow it).

The sample at which the code epoch occurs is the last sample of its period.
At that sample the six sums, including that sample's products, are copied to
the channel's dump register with X as it stood before the sample (the
transmit-epoch tick of the period that ends), the generation G and the first
flag. The sums then clear, so the next sample is the first of the new period,
and the first flag clears. The period that begins at the start sample is
period 0 and its dump is dump 0, which carries ``s_dump_first`` high. Dump 0
can hold fewer samples than a full period.

The dump register is written at the end of clock s + 1, and ``dump_pending``
bit c rises in clock s + 2. The dump register does not change while the bit
is set, except that a new dump replaces it. A new dump that finds the bit set
in clock s + 1, with no acknowledge, start or enable clear for the channel in
that clock, raises ``overrun_evt`` bit c in clock s + 2. An acknowledge (``s_dump_ack`` with
``s_dump_sel`` = c) clears the bit in the next clock. An acknowledge in clock
s + 1 of a new dump of the same channel leaves the bit set, with the new dump
and no overrun.

An accepted start and an enable clear of the channel (the clocks in which G
advances, section Enable and generation) clear the bit at the end of their
clock g, so a dump of an earlier generation is never served. The bit is low in
clock g + 1 whatever else falls in clock g: an acknowledge, a new dump (clock
g is clock s + 1 of a sample that ends a code period) or a new dump that finds
the bit set. Such a dump is still written to the dump register with the old G,
but it never becomes pending and raises no ``overrun_evt``.

``s_dump_*`` are registered: they show the dump register of the channel given
by ``s_dump_sel`` in the previous clock. ``s_dump_gen`` is the generation in
which the dump was taken. ``s_dump_init_carr`` and ``s_dump_init_code`` are
the carrier and code words of the record that started the channel's current
generation.

Loop words and the deadline
---------------------------

``s_upd_valid`` writes ``s_upd_carr`` and ``s_upd_code`` into channel
``s_upd_ch``'s pending words, and sets their valid flag, only when
``s_upd_gen`` equals the channel's generation in the same clock (as shown on
``ch_gen``). A later update replaces an earlier one that has not been loaded.
An accepted start and an enable clear empty the pending words at the end of
their clock, including an update accepted in that same clock, so an update
never survives a start.

At a code epoch the pending words are loaded into WC and WK if their valid
flag is set, and the flag clears. The pending words are those of the last
update accepted in a clock up to and including clock s, and an update accepted
in clock s + 1 or later waits for the next code epoch. The new words govern the
increments from the next sample on. With dump k taken at the code epoch that
ends period k, the loop engine's update for dump k is loaded at the code epoch
that ends period k + 1 and governs period k + 2.

The deadline check is armed from the second code epoch after a start. At an
armed code epoch with no valid pending words, WC and WK are kept and
``deadline_evt`` bit c is high in clock s + 2. The words then stay in force for
one more period, and a late update is loaded at the following code epoch.

Aids
----

``aid_valid`` in clock c loads ``carr_aid``, ``code_aid`` and ``code_aid_rem``
into the bank's aid registers. They apply to every sample in a clock after c,
and a sample in clock c still uses the previous values. All three reset to
zero. When a word load and an aid change first take effect at the same
sample, that sample's increment uses both.

A DAC step of dW LSBs leaves each carrier loop the part of the frequency step
that the aid does not cancel. Rounding the old and the new carrier aid to
whole NCO units leaves at most one unit (3.8 mHz). An error in ``AID_GAIN``
adds that error times dW, which is at most 2^-17 dW units (0.03 Hz for a
full-scale step) when the host rounds the gain to its 16 fractional bits. A
satellite's Doppler D is scaled by the step as well, which adds D times the
fractional frequency step (1 mHz for 5 kHz and 0.2 ppm). The aid applies from
the first sample after the clock in which the frame ends, which is the clock in
which the DAC output changes, so the NCOs follow the oscillator from the same
sample and the step leaves no phase error. The code aid carries the
remainder of its division by 1540, so the code NCO is left with the carrier
residual divided by 1540.

Starts
------

A start record (carrier word, code word, chip index, chip fraction,
transmit-epoch tick, start tick) arrives from the host on ``s_start_*`` or
from acquisition on ``s_ho_*``. Both words exclude the aid. The chip index
must be 0 to 1022. A record in clock c is checked in clock c + 2 against the
tick T_c of clock c:

    d = (start tick - T_c) mod 2^48

The record is rejected when d is 2^47 or more (a start tick in the past) or
when d is less than 64. The 64 ticks leave time to fetch the channel's first
three code words. A rejected record changes nothing in the channel and raises
``start_err_evt`` bit c in clock c + 3.

An accepted record takes effect at the end of clock c + 2, and the channel
processes no sample in clock c + 2. The channel stops whatever it was doing,
G advances by one (modulo 16, seen on ``ch_gen`` from clock c + 3), and the
channel enters the waiting mode with:

* P = 0, C = 0, F and K from the record, X from the record,
* WC and WK from the record, also kept as the init words for ``s_dump_init_*``,
* R = the channel's seed, every sum 0,
* pending words and pending correction invalid, no pending dump, epoch count 0,
  first flag set.

The channel then runs from the first used sample whose clock s satisfies

    (T_c + (s - c) - start tick) mod 2^48 < 2^47

and that sample is processed as described above with the record's state.
T_c + (s - c) is the tick of clock s on the time scale of clock c, so while
the tick counts one per clock this is the first sample whose tick is at or
after the start tick. ``ch_running`` rises in the clock after the start
sample, and an accepted record on a running channel lowers it from clock
c + 3. The channel's first three code words are fetched within 48 clocks of
the record, so the start sample always finds them.

A time step (``tstep_stb`` in clock e, D = ``tstep_ticks``) in clock c or
later adds D to the record's start tick, as it does to the tick, both while
the record is checked and while the channel waits, for host and handover
records alike. The record therefore starts at the sample it was made for,
whatever steps fall between clock c and the start. The check in clock c + 2
compares values of one time scale and is not affected. X is not moved, so
the pseudorange of a channel that starts after a step jumps by D, as those of
running channels do. The channel compares the start tick with the tick of
clock s - 3 plus 3, so the bank delays the step by two clocks: the record
registered in clock c + 1 takes D of a step in clock c, and a waiting channel
takes D of a step in clock e at the end of clock e + 2. The channel adds the low
24 bits of D in clock e + 1, to the start tick it will hold in clock e + 2, and
the high bits with that carry in clock e + 2, because one 48-bit add after the
step's fan-out to every channel does not fit in a clock.

A start record for a channel whose ``ch_enable`` bit is low in clock c + 2, or
for a channel number above 11, is ignored without an event. A host record
replaces a record still waiting on the same channel.

A handover is dropped, with the target channel's bit of ``ho_drop_evt`` high in
clock c + 3, when a host record for the same channel arrived in the same clock
c, or when the channel is waiting on a host record in clock c + 2. Otherwise it
is checked and taken like a host record, and it replaces a waiting handover.
The enable and channel number rule comes first: a handover for a channel above
11 or with its enable bit low in clock c + 2 is ignored without an event, also
beside a host record. A handover beside a host record that is rejected for its
start tick is still dropped with the event.

A taken handover that is still waiting for its start tick is dropped when a
host record for the same channel replaces it. The channel's bit of
``ho_drop_evt`` is then high in clock c + 3 of that host record. A host record
rejected for its start tick replaces nothing, and the handover keeps waiting.
Once the channel runs on the handover, a host record restarts it without an
event. The two drop rules can raise the bits of two channels in one clock.

Enable and generation
---------------------

A channel whose ``ch_enable`` bit is low processes no sample. In the first
clock with the bit low after it was high (an enable clear), G advances by one
(seen from the next clock), the channel becomes idle (``ch_running`` low from
the next clock), a waiting start is dropped, the pending words and pending
correction become invalid, and a pending dump is dropped (section Correlators
and dumps). Once the bit is high again the channel stays idle until a start
is accepted.

G is 0 after reset and is advanced only by an accepted start and by an enable
clear. A start and an enable clear never fall in one clock, because a start in
a clock with the bit low is ignored.

Transmit-epoch correction
-------------------------

``s_txc_valid`` with ``s_txc_ch`` = c and ``s_txc_gen`` equal to the channel's
generation in that clock stores ``s_txc_ticks`` (32-bit two's complement) as
the channel's pending correction, replacing one not yet applied. A command with
another generation is refused. It changes nothing, and ``txc_refuse_evt`` bit
c is high in the next clock. A command for a channel number above 11 is
ignored without an event.

At a code epoch, X becomes (X + 81,840 + C) mod 2^48, where C is the pending
correction, sign-extended, or zero if none is pending. The correction then
leaves the pending state. As for loop words, the pending correction is that of
the last command accepted in a clock up to and including clock s, and a
command accepted in clock s + 1 or later waits for the next code epoch. A
start or an enable clear discards a pending correction, including one accepted
in the clock where the start takes effect or the enable is cleared. The dump
at that epoch still carries the old X.

Missed samples
--------------

The bank relies on one used sample in every five-clock slot. It misses or
gains a sample in clock s when either of these holds:

* a used sample in clock s does not come exactly five clocks after the
  previous used sample (a gap, or an early or late sample),
* ``smp_valid`` is high in clock s and the sample is ignored because clock
  s - 1 held a used sample.

The first used sample after reset has no previous used sample and is never
counted. The bank counts the clocks since its last used sample, saturating at
7, and only ``rst_n`` clears the count. ``CTRL.RUN`` does not change the rule,
so the first sample after ``CTRL.RUN`` can mark channels although it is no
cadence error.

At such a sample in clock s, every channel whose ``ch_enable`` bit is high in
clock s, which is running or waiting in clock s, and which has no accepted
start taking effect in clock s, sets its lagged flag at the end of clock s. A
waiting channel is marked because its record was made for a sample of the
slots as they stood when the start was accepted, and a sample off them moves
its start sample. A waiting channel is marked even where a gap kept the slots
in place, so a channel started while the samples are stopped is marked by the
first sample of their return, and the host starts channels once the samples
are back. A channel that is idle in clock s is not marked by it, and neither
is a channel whose start takes effect in clock s. A sample off the slots
before that clock is seen by the host only through ``CADENCE``. A channel
whose start sample is the used sample of clock s is marked by that sample
when it is off the slots. Used samples in clocks 0, 2, 5 and 10, for example,
mark the running and waiting channels in clocks 2 and 5, and samples in
clocks 0, 1 and 5, of which the one in clock 1 is ignored, mark them in clock
1 only.

A start sample that comes five clocks or more after the start tick has missed
a slot as well. The start sample in clock s is late when the value (T_c + (s -
c) - start tick) mod 2^48 of the start condition (see Starts) is 5 or more,
and a late start sample sets the channel's lagged flag at the end of clock s.
On the five-clock cadence every start sample comes zero to four clocks after
its start tick, so a late start sample follows a gap that has already marked
the waiting channel.

``ch_lagged`` bit c is high from the clock after the sample that sets the
flag. The flag clears at the end of every clock in which G advances, that is
clock c + 2 of an accepted start (``ch_lagged`` low from clock c + 3, with the
new generation) and the clock of an enable clear (low from the next clock).
No sample marks the channel in those clocks. Nothing else clears the flag, so
a rejected start leaves it set.

While the flag is set, and at the sample that sets it, the channel's epoch
latch has ``s_meas_valid`` low (see Epoch latch), so no latch of the channel
taken at or after that sample is valid. A latch taken before it keeps its
values until the next epoch strobe, and a solve already under way may still
read it (Time solution, section Measurement read). The NCOs, correlators,
dumps, loop words, corrections and the deadline go on as for any running
channel. The mark raises no event, and the host restarts the channel to bring
it back into the solution.

Epoch latch
-----------

In a clock with ``epoch_stb`` every channel copies its P, C, F, K, X and G as
they stand before any advance in that clock, and ``meas_tick`` takes ``tick``
of that clock. ``s_meas_valid`` of a channel is high when the channel
processes that sample, which includes a channel whose start sample it is (it
then latches the record's state), and its lagged flag is neither set before
that sample nor set by it (see Missed samples). A code epoch, a word load or a
correction at the same sample does not reach the latch. ``latch_done`` is high in the clock
after ``epoch_stb``, and the latched values and ``meas_tick`` hold until the
next epoch strobe. The latch also holds a correction flag (``s_meas_txc``),
high when a transmit-epoch correction was taken at a code epoch after the
previous epoch latch of the channel. A correction taken at a code epoch in
the clock of the epoch strobe belongs to the next latch, as the tick it moves
does. A start or an enable clear clears the flag. ``s_meas_*`` are
registered: they show the latch of the
channel given by ``s_meas_sel`` in the previous clock. When ``s_meas_valid``
is low the other values carry no meaning. An epoch strobe that comes with a
sample that is not used (one clock after a used sample) leaves every channel's
``s_meas_valid`` low.

Code RAM and arbiter
--------------------

The code RAM is a 512 x 32 two-port RAM of which 384 words are used, word w
of channel c at address 32 c + w. ``s_code_wr`` writes ``s_code_wdata`` to
``s_code_addr`` in its clock and never waits. A write while ``rst_n`` is low is
refused.

The read port is shared by fourteen requesters in round-robin order: channels
0 to 11, the host port and the acquisition port. In each clock the arbiter
grants the first requester at or after its pointer, the RAM reads the word in
that clock, the data are returned in the next clock, and the pointer moves to
the requester after the one granted. A request therefore waits for at most 13
other grants.

The host port takes ``s_code_rd`` with ``s_code_addr`` in a clock c in which
no host read is outstanding. The request can be granted from clock c + 1, and
``s_code_rvalid`` is high for one clock with ``s_code_rdata`` at most 15 clocks
after clock c. The request is
outstanding up to and including the ``s_code_rvalid`` clock, so ``s_code_rd``
may be held high for a whole APB access. The acquisition port
(``s_acq_rd``, ``s_acq_addr``, ``s_acq_rvalid``, ``s_acq_rdata``) works the
same way.

A channel holds the word of chip K, the following word and the last chip of
the preceding word. When the chip index enters a new word, the channel asks
for the word after it from the next clock on, and the word arrives within 15
clocks of the change. The channel needs it only after at least 30 more chip
advances, which take at least 30 samples, or 60 clocks, because a sample
advances the code by less than one chip. No channel ever waits for a chip.
Word 31 holds chips 992 to 1022, so the word after word 31 is word 0.

The bank keeps one written flag per code word, cleared by ``rst_n`` and set by
``s_code_wr``. A read of a word whose flag is clear, by a channel, the host
port or the acquisition port, makes no RAM access and returns zero, so such a
word gives the chip value +1 for all its chips. A start on a channel whose
code has not been written since reset is therefore taken, and tracks that
all-zero code.

A host write to a word that a running channel still has to fetch reaches the
channel; a word already fetched keeps its old chips. The order is free, so
the code of a running channel should be written only while it is idle.

Channel module
--------------

``mw_track_channel`` is instantiated twelve times. Its parameters set the
widths, so that a formal harness can reduce them. The shipped values are:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``NCO_W``
     - 32
     - phase fraction, chip fraction and word width (at least 13)
   * - ``CYC_W``
     - 32
     - carrier cycle count
   * - ``CHIP_W``
     - 10
     - chip index; a code period has 2^CHIP_W - 1 chips
   * - ``TICK_W``, ``TICK_LO_W``
     - 48, 32
     - tick width and the split of the tick additions
   * - ``ACC_W``
     - 18
     - correlator sums
   * - ``GEN_W``, ``TXC_W``
     - 4, 32
     - generation and correction widths
   * - ``CODE_TICKS``
     - 81,840
     - advance of X per code period
   * - ``SEED``
     - per channel
     - LFSR seed

The bank decodes the channel number of every command, checks the generation
of updates and corrections, decides starts and holds the aid registers, the
global accumulator and the tick history. The channel sees only its own
strobes.

Port timing
-----------

.. list-table::
   :header-rows: 1

   * - Input in clock c
     - Effect
   * - ``smp_valid`` (used sample, clock s)
     - sample processed in clocks s and s + 1; ``dump_pending``, ``overrun_evt`` and ``deadline_evt`` in clock s + 2
   * - ``smp_valid`` of a sample off the cadence, or of a late start sample (clock s)
     - ``ch_lagged`` of every marked channel high in clock s + 1
   * - ``epoch_stb``
     - ``latch_done`` and the latch readable in clock c + 1
   * - ``s_dump_sel``, ``s_meas_sel``
     - selected values in clock c + 1
   * - ``s_dump_ack``
     - pending bit low in clock c + 1
   * - ``s_start_valid``, ``s_ho_valid``
     - new generation, ``dump_pending`` bit low and ``ch_lagged`` low, or ``start_err_evt``, ``ho_drop_evt``, in clock c + 3
   * - ``s_upd_valid``
     - pending in clock c + 1, used at the first code epoch in clock c or later
   * - ``s_txc_valid``
     - pending in clock c + 1, used at the code epoch of the first used sample in clock c or later; ``txc_refuse_evt`` in clock c + 1
   * - ``aid_valid``
     - aids used by samples after clock c
   * - ``tstep_stb``
     - start tick moved by ``tstep_ticks`` for a record received in clock c or earlier, in a waiting channel from clock c + 3
   * - ``ch_enable`` bit low
     - no sample processed in clock c; generation advanced, ``dump_pending`` bit low and ``ch_lagged`` low in clock c + 1 after an enable clear
   * - ``s_code_rd``, ``s_acq_rd``
     - read data at most 15 clocks later

Every ``*_evt`` output is a one-clock pulse per channel.

Proof and assertions
--------------------

The proof in ``dv/formal/nco_integral`` takes one channel at reduced widths
(14-bit phase fraction and chip fraction, 4-bit cycle count, 63 chips a code
period, 16-bit ticks, 8-bit correction) with every input free, except that a
start comes only while the channel is enabled, a start chip is a valid chip,
a code word is granted only when requested and samples are at least two
clocks apart, as the bank guarantees. Beside the channel the harness
keeps its own integrals in wide arithmetic: the carrier phase as one
cycles-and-fraction sum of the increments, the code phase as chips times
2^12 plus fraction reduced modulo one code period, and the transmit-epoch
tick. It keeps its own words in force, pending words and pending correction
by the rules above, its own start tick moved by every time step, and its own
lagged flag by the rules of Missed samples, with the bank's missed-sample
strobe free and a start sample late when the tick inputs put it five ticks or
more after that start tick. It asserts in every clock after a start and
between samples that the channel's phases, transmit-epoch tick and words
equal its own, in every clock that the pending words, correction, start tick
and lagged flag do, and at every epoch latch and dump that the values at the
ports equal the harness's values at that sample, with ``s_meas_valid`` low at
a latch that the lagged flag keeps out. It also asserts that a start or an
enable clear leaves no dump pending and raises no ``overrun_evt``. The aids,
the remainder carry, loop updates, corrections, time steps, starts and enable
clears arrive at any clock. The proof is unbounded, by k-induction with a base
case and an induction step of 16 clocks each (``make formal``).

The bound checker of the channel states the same integrals as concurrent
assertions, and adds the dump handshake (the pending flag holds until an
acknowledge, a start or an enable clear, is low after a start or an enable
clear, which raise no overrun, and the dump register is stable while
pending), word loads only at code epochs, and that the next code word has
always arrived when the window needs it. The bound checker of the bank asserts that the read grant is
one-hot or empty, goes only to a requester, is never withheld while a
request waits, and reaches every requester within 13 clocks of waiting, and
that host and acquisition reads are answered within 15 clocks. It also
keeps its own count of the clocks since the last used sample and its own
start tick of each waiting channel, and asserts that a sample off the cadence
and a late start sample mark exactly the channels given in Missed samples,
that the flag falls only where the generation advances and is never set on a
channel that is not running, and that no latch taken while the flag is set,
or at the sample that sets it, is valid. The channel's checker asserts the
last of these against the channel's own flag.
