Acquisition
===========

The acquisition engine (``mw_acq``) finds one satellite from a cold start and
starts a tracking channel on it. It mixes the live samples to baseband,
decimates them to 2.046 Msps 4-bit complex samples and captures 4 ms in the
capture RAM. It then searches 2,046 half-chip code phases over 21 Doppler bins
of 500 Hz with 128 parallel correlators and 4 ms noncoherent sums. A peak that
passes the peak-to-second-peak test is confirmed on a fresh capture by a
verification dwell, and a confirmed peak is handed over to the target channel
with its code phase propagated to a start tick in the future. A failed test
starts a new attempt, up to a host count.

The host loads the satellite's code into the target channel's code region
before the search, and the engine reads it through the code RAM arbiter's
acquisition port.

Sizes
-----

``mw_acq`` has three parameters. The top level uses the defaults, and the
unit testbench also runs smaller sizes.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``GROUPS``
     - 16
     - code-phase groups of 128 half-chip phases, 1 to 16
   * - ``BINS``
     - 21
     - Doppler bins, odd, 1 to 21
   * - ``MS``
     - 4
     - milliseconds in a capture, 1 to 4

The main search covers the phases 0 to K - 1, with K = 2,046 when ``GROUPS`` is
16 and K = 128 ``GROUPS`` otherwise. A capture holds S = 2,046 ``MS``
samples. The number of cells of a main search is N = K ``BINS`` (42,966 at
the defaults).

Front end
---------

The front end runs at the live sample rate and takes every sample
(``smp_valid``), also samples less than five clocks apart. Sample i of a
capture (i = 0 for the first captured sample) has the value s_i of
``smp_data`` (+1, +3, -1, -3). A 32-bit carrier NCO at the plain IF word
``cfg_if`` (no steering aid) has the phase

    phi_i = i * cfg_if mod 2^32

so the phase is zero at the first sample of every capture. Its top four bits
p = phi_i[31:28] select one of 16 entries of the rotation table

    C[p] = round(6 cos((p + 1/2) pi / 8)),   S[p] = round(6 sin((p + 1/2) pi / 8))

that is C = 6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1, 1, 3, 5, 6 and
S = 1, 3, 5, 6, 6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1. The sample is
rotated by exp(-j phi):

    I_i = s_i C[p],   Q_i = -s_i S[p]

The decimator sums eight rotated samples (an integrate-and-dump filter) and
keeps every sum:

    X_n = I_8n + ... + I_8n+7,   Y_n = Q_8n + ... + Q_8n+7

Its response is H(f) = sin(8 pi f / fs) / (8 sin(pi f / fs)) with fs =
16.368 MHz, so the first null is at 2.046 MHz and the C/A main lobe
(+-1.023 MHz) is attenuated by at most 3.9 dB at its edges. The sum over half
a chip loses nothing for a window aligned with the chips, and the search grid
of half a chip leaves at most a quarter chip between a cell and the signal,
which costs at most 2.5 dB (1.2 dB on average) of correlation.

The quantizer scales each sum by the host shift ``cfg_scale`` (sh), rounds
and saturates symmetrically to 4 bits:

    q(x) = sat7(floor((x + 2^(sh-1)) / 2^sh)) for sh > 0,   q(x) = sat7(x) for sh = 0

where sat7 clamps to -7 ... +7. The captured sample n is (q(X_n), q(Y_n)).
With 2-bit samples whose threshold sits near one noise sigma, the sums have a
standard deviation of about 23 per component, so the recommended shift is 3.

Capture
-------

A capture takes S samples (8,184 at the defaults) into the 1,024 x 64 capture
RAM (``mw_ram_1p``), eight to a word. Sample n is held in word n / 8 (integer
division), byte n mod 8, with I in bits 3:0 and Q in bits 7:4 of the byte, both
two's complement. A word that the capture does not fill (S not a multiple of
8) has zeros in its unused bytes. A capture takes 8 S input samples, 4 ms at
the nominal rate.

A capture begins with the first sample in a clock after it is requested. In
the clock of that sample the engine records the tick of the sample
(``res_capt_tick``) and latches the aid words in force for that sample: the
engine keeps its own copies of ``carr_aid`` and ``code_aid``, loaded by
``aid_valid`` under the tracking bank's rule (a sample in the clock of
``aid_valid`` still uses the previous words). The same clock restarts a
32-bit sample counter at 0 for that sample. The counter counts every sample
and wraps.

Code
----

At an accepted start the engine reads the 32 code words of the target
channel (addresses 32 ``cfg_ch`` + w) through the acquisition port into a
local 1,023-bit code register, one request outstanding at a time. The read
overlaps the first capture. Chip c (0 to 1,022) is bit c mod 32 of word c /
32. A half-chip index h (0 to 2,047) stands for chip floor(h / 2) mod 1,023,
and its replica value is +1 for a chip bit of 0 and -1 for a chip bit of 1.
The code is read once a search. A code write to a word that the load has
not read yet reaches this search, a write to a word already read reaches the
next search only, and for a word read in the clock of the write the order is
free, as for a channel. The code should therefore be written before the
start.

Search
------

A search is made of passes. A pass has a start phase k0 (0 to 2,045), a wipe
word w and a bin tag. It streams the whole capture at one sample per clock
through the Doppler wipe and the correlators.

Wipe
~~~~

The wipe NCO phase is psi_n = n w mod 2^32 for capture sample n, zero at the
start of every pass. With p = psi_n[31:28] and the rotation table above,

    I'_n = I_n C[p] + Q_n S[p],   Q'_n = Q_n C[p] - I_n S[p]

which lies within +-56. The wipe word of a bin with Doppler D (in carrier
NCO word units at the live sample rate, as ``cfg_dopp``) is w = 8 D mod 2^32,
because a captured sample lasts eight live samples. Bin b of a search with
``BINS`` bins has the Doppler

    D_b = cfg_dopp + (b - (BINS - 1) / 2) * 131,200   (32-bit two's complement, wrapping)

131,200 is 499.9996 Hz in carrier word units.

Correlators
~~~~~~~~~~~

Correlator j (0 to 127) of a pass tests the phase k0 + j. For capture sample
n it adds the replica value r = c((k0 + j + n) mod 2,046) of the half-chip
index times the wiped sample. Its two 18-bit sums over millisecond m
(samples 2,046 m to 2,046 m + 2,045) are

    A_j,m = sum r I'_n,   B_j,m = sum r Q'_n

The replica comes from a 128-tap shift register of half-chip values. Before
the stream the register is loaded with the 128 half-chips k0 ... k0 + 127
(mod 2,046). Each stream clock then shifts it by one half-chip.

Holding bank and squarer
~~~~~~~~~~~~~~~~~~~~~~~~

At the end of each millisecond the 256 sums move to a holding bank, rounded
to 12 bits,

    a = floor((A + 32) / 64),   b = floor((B + 32) / 64)

and the correlators start the next millisecond from zero. One pipelined
squarer then adds the power a^2 + b^2 (23 bits) of each correlator to its
noncoherent cell while the next millisecond accumulates. After the last
millisecond the cell of correlator j is

    E_j = sum over m of (a_j,m^2 + b_j,m^2)   (25 bits)

Bin maxima
~~~~~~~~~~

A 128-entry bank keeps, for each correlator, the largest cell over the bins of
the group and its bin tag. The first pass of a group writes the entry, and a
later pass replaces it only with a cell strictly larger, so a tie keeps the
lower bin. The last pass of the group streams the 128 updated entries out in
correlator order, one a clock, as its last millisecond completes the cells.

Noise floor
~~~~~~~~~~~

Every cell E_j of a main-search pass whose phase k0 + j is below K is added
to the 48-bit noise sum. The noise floor is the mean cell, the noise sum
divided by N. The engine never divides: every test that uses the floor
multiplies instead.

Peak tracker
~~~~~~~~~~~~

The bin maxima of the main search reach the peak tracker in phase order, one
group after the other, as values v[k] for k = 0 to K - 1 (phases at or above
K are ignored). The tracker finds the peak P = v[p], the largest value, at
the lowest phase p on a tie, and the second peak Q, the largest v[k] whose
cyclic distance ``min(|k - p|, K - |k - p|)`` from the peak is more than 2. Q is 0
when no such phase exists.

The tracker works on the stream without a second pass. Over the phases 2 to
K - 1 it keeps the peak so far and a running maximum over the phases from 2 up
to the phase three behind the current one, which becomes the second peak when
a new peak is found. A later value more than two phases past the peak can
raise the second peak. Because the distance of phases 0 and 1 to a late peak is
known only at the end, the tracker keeps v[0] and v[1] apart, together with the
maxima over the phases 3 to K - 3 and 4 to K - 2, which are the second peaks of
a final peak at 0 and at 1. At the end v[0] wins a tie over v[1], and both win
a tie over the peak of the phases from 2 up. For a final peak p of 2 or more,
v[0] joins the second peak when 2 < p < K - 2, and v[1] when 3 < p < K - 1.
The result is final two clocks after the entry of phase K - 1.

Main search
~~~~~~~~~~~

The main search makes ``GROUPS`` x ``BINS`` passes, group by group, and
within each group bin by bin from 0 to ``BINS`` - 1. Group g has k0 = 128 g
and the bins carry the tags 0 to ``BINS`` - 1. Its result is the peak P with
its phase p and bin, the second peak Q and the noise sum.

A pass takes 128 clocks to load the code taps and S clocks to stream. The
squarer and the bin maxima of one pass overlap the stream of the next. The
exact clock count of a pass and of a search is given under Timing.

Decision
--------

The peak test passes when

    P * 256 >= cfg_ratio * Q

with ``cfg_ratio`` an unsigned 16-bit ratio with 8 fractional bits.

A passing peak is confirmed by a verification dwell on a fresh capture. The
peak phase is first carried to the first sample of the new capture (see
Phase propagation) and rounded to the nearest half-chip k_c. The dwell makes
three passes with k0 = (k_c - 64) mod 2,046 at the bins b - 1, b and b + 1 of
the peak (tags 0, 1 and 2; the bins may be -1 or ``BINS``), so that
correlators 63, 64 and 65 test the phases k_c - 1, k_c and k_c + 1. Its result
is the largest of these 3 x 3 cells, V, with its phase (k0 + j mod 2,046 for
correlator j) and bin (b - 1 + tag), on a tie the lower correlator, then the
lower bin. The dwell passes when

    V * N * 256 > cfg_dwell * noise sum

with ``cfg_dwell`` an unsigned 16-bit threshold with 8 fractional bits and the
noise sum of the same attempt's main search. That is V above ``cfg_dwell`` /
256 times the noise floor.

A failed peak test or a failed dwell starts a new attempt with a new main
capture, up to ``cfg_attempts`` attempts (0 acts as 1). A decision of an
attempt that has slipped fails as well (see Sample cadence). When the last
attempt fails, the search ends without a detection and starts nothing. Every attempt
begins by clearing the results of the one before (P, Q, their cell, the noise
sum and the dwell results), so at the end of a search all results belong to its
last attempt. The dwell results are zero when that attempt failed its peak
test.

The reset values are the recommended settings: ``ACQ_RATIO`` 0x0100 (1.0),
``ACQ_DWELL`` 0x03AB (3.668) and four attempts. With a ratio of 1.0 every peak
goes to the dwell, which alone keeps false detections down, because a higher
ratio turns away correct peaks at 38 dB-Hz faster than it allows a lower dwell
threshold. The dwell threshold is the smallest that keeps the chance of a false
detection over four noise-only attempts at or below 1%. Both were derived from
the model alone, on streams apart from those of the detection figure, and the
detection target is measured with them (``make acq-figure``, described in the
verification guide).

Phase propagation
-----------------

The code phase of a cell at phase k, measured on a capture whose first
sample has the count 0, is k / 2 chips at that sample. At a sample with the
count M it is, in 32.32 chips,

    ph = k * 2^31 + M * W   (64 bits, wrapping)

with W = 0x1000_0000 + cd(D) the code word of the cell's bin Doppler D (the
apparent rate, aid included) and cd(D) the code Doppler of a carrier Doppler,

    cd(D) = floor((D * 2,788,940 + 2^31) / 2^32)   (D signed, 2,788,940 = round(2^32 / 1,540))

The chip index is floor(ph / 2^32) reduced modulo 1,023 and the fraction is
ph mod 2^32. The reduction folds 10-bit digits, because 2^10 is 1 modulo
1,023, and never divides.

For the dwell, M is the count of the dwell capture's first sample on the main
capture's counter, and the rounded half-chip is k_c = 2 c + h, where c is
floor((ph + 2^30) / 2^32) mod 1,023 and h is bit 31 of ph + 2^30.

Handover
--------

A passing dwell hands the satellite over when ``cfg_handover`` is 1. The
handover sample is the first sample in a clock after the dwell decision. With
t_h its tick and M_h its count on the dwell capture's counter, the start
record is

* start tick t_s = t_h + 5 L (mod 2^48), with L = 1,024 samples,
* chip index and fraction of ph for the dwell cell's phase and bin at the
  count M = M_h + L,
* carrier word ``cfg_if`` + D - carrier aid latched at the dwell capture,
* code word 0x1000_0000 + cd(D) - code aid latched at the dwell capture,
* transmit-epoch tick X = t_s - 80 * chip index (mod 2^48),

where D is the Doppler of the dwell cell's bin. The record reaches the
tracking bank on ``m_ho_*`` for channel ``cfg_ch`` in one clock
(``m_ho_valid``) long before t_s. The channel starts at the first sample at or
after t_s, which at the nominal cadence is the sample with the count M_h + L.
An attempt with a sample off that cadence hands nothing over (see Sample
cadence).
Its initial transmit-epoch tick makes the pseudorange about zero. The host
learns the true transmit time from the navigation data and corrects X with
the channel's transmit-epoch command (``CH_CMD.TXCORR``).

The tracking bank takes the record like a host start. A running target
channel is restarted on the new satellite.

A time step (``tstep_stb`` with D = ``tstep_ticks``) in a clock from the
handover sample to the clock before ``m_ho_valid`` adds D to t_h for the
start tick, so the record still starts at the sample with the count M_h + L.
X is formed from the start tick without these steps, so the channel's
pseudorange jumps by D as those of running channels do. A step in the clock
of ``m_ho_valid`` or later is applied by the tracking bank (Starts in the
Tracking chapter).

The host wins every conflict over the target channel, so a handover never
replaces what the host has done to that channel during the search. The engine
keeps a touched flag for the target. It is cleared by the accepted start and
set by any of the following in a clock from the one after the start up to the
clock before ``m_ho_valid`` would come:

* a host start on the target channel (``host_start_valid`` with
  ``host_start_ch`` = ``cfg_ch``),
* the target channel's ``ch_enable`` bit low,
* a host code write into the target's code region (``host_code_wr`` with
  ``host_code_addr`` from 32 ``cfg_ch`` to 32 ``cfg_ch`` + 31).

A handover on a touched target is not issued. In the clock where
``m_ho_valid`` would have come, the engine raises the target channel's bit of
``ho_drop_evt`` for one clock instead and sets ``stat_ho_drop``. The search
ends there as usual, with ``done_evt`` and ``stat_detected``, and the
``m_ho_*`` words are loaded with the dropped record, so the host can read
it. The registers raise ``HANDOVER_DROP`` and the channel's handover-dropped
status bit from ``ho_drop_evt``. The target channel must therefore be enabled
and its code written before the start.

From the clock of ``m_ho_valid`` on, the tracking bank's rules apply (see
Starts in the Tracking chapter). A host start on the target in that clock, one
waiting on the channel, and one that replaces the handover record while it
waits for t_s all drop the handover with ``HANDOVER_DROP`` and the channel's
handover-dropped status bit. An enable bit cleared in the clock of
``m_ho_valid`` or in the two clocks after it makes the bank ignore the record
without an event.

With ``cfg_handover`` at 0 a passing dwell ends the search as a detection and
starts nothing.

Sample cadence
--------------

The propagation relates the sample count to the tick at exactly five clocks a
sample, so it holds only while no sample is missed or added between the first
sample of the main capture and the handover sample. A sample is off cadence
when it does not come exactly five clocks after the sample before it, and the
first sample after reset, which has none before it, is off cadence. The
engine counts the clocks since the last sample, saturating at 7, so a
spacing is counted in clocks and a time step does not change it.

An attempt slips when an off-cadence sample comes in a clock after the first
sample of its main capture, up to and including its handover sample. The first
sample of the main capture is exempt, because the count starts there. This
covers a gap inside a capture, which would also corrupt the capture.

The slip is checked at every decision of the attempt, and the handover sample
counts as its last decision. A decision in clock d fails when the attempt has
slipped in a clock up to and including d. A peak decision or a dwell decision
then fails whatever its test gives, and a handover sample fails instead of
starting the propagation. A failed decision of either kind is handled like a
failed test, so the next attempt requests its capture in the clock after it,
or after the last attempt the search ends with ``done_evt`` in the clock after
it. A slipped attempt therefore never issues or drops a handover.

The tracking bank marks its running and waiting channels lagged by the same
spacing rule (Tracking bank, section Missed samples), because the start tick
is taken from the handover sample's own tick and a handover sample that comes late by a
single clock would start the channel one sample late. A false alarm costs one
attempt.

No status bit of its own shows a slip. A failed decision counts in
``stat_attempts`` like a failed test, and a search whose last attempt slipped
ends without a handover and with ``stat_detected`` low. The off-cadence
samples set ``CADENCE``, except the first sample after ``CTRL.RUN``, which
still fails the attempt when it is off cadence. Samples after the handover
sample are not checked by the engine.

An abort wins over a failed decision in the same clock, as over any decision,
so no new attempt begins. An abort in the clock of a failing handover sample
leaves ``stat_detected`` high, as the passing dwell set it, beside the abort
status.

Control
-------

``acq_start`` (``ACQ_CMD.START``) in a clock with the engine idle and
``cfg_ch`` at most 11 starts a search. The engine is idle in the clock of
``done_evt``, so a start in that clock is accepted. The configuration inputs
(``cfg_ch``, ``cfg_scale``, ``cfg_attempts``, ``cfg_handover``, ``cfg_if``,
``cfg_dopp``, ``cfg_ratio``, ``cfg_dwell``) are copied in the clock of the
start, so a register write during a search applies to the next search. The
accepted start clears the status bits and every result to zero. A start while the engine is busy, or
with ``cfg_ch`` above 11, changes nothing but sets the sticky
``stat_refused``, which the next accepted start clears.

``acq_abort`` (``ACQ_CMD.ABORT``) in clock c while busy stops the search: the
engine is idle from clock c + 1, ``done_evt`` is high in clock c + 1 with
``stat_aborted`` set, and no handover is issued after clock c. A code read
still in flight is completed on the port and discarded, and the first request
of a following search waits until that reply has come back, so a discarded
reply is never taken as code. An abort while idle,
also in the clock of ``done_evt``, does nothing. An abort and a start in one
clock (one ``ACQ_CMD`` write) are an abort, and the start is neither taken nor
refused.

``done_evt`` is high for one clock at the end of every search (detection, no
detection or abort) and sets ``ACQ_DONE``. ``stat_busy`` is high from the
clock after an accepted start to the clock of ``done_evt``, and ``stat_done``
is set in the clock of ``done_evt``, so both are high in that clock.
``stat_detected`` is set in the clock after a passing dwell decision and
cleared in the clock after a handover sample that fails, and
``stat_handover`` with ``m_ho_valid``, which comes in the clock of
``done_evt``. ``stat_ho_drop`` is set instead of ``stat_handover``, with
``ho_drop_evt``, when the handover is dropped for a touched target. ``stat_attempts`` is 1 from the clock after the start and counts
up in the clock after each failed decision that begins a new attempt.
``stat_state`` is 1 from the clock after the start, for the main capture and
code read. It is 2 from at most 8 clocks after the ``smp_valid`` clock of the
main capture's last sample (the exact clock is free) to the peak decision, and
3 from the clock after a passing peak decision to the end of the handover. A
failed decision that begins a new attempt sets it to 1 from the clock after
the decision. ``res_clocks`` is d - s for a search accepted in clock s and
ended by ``done_evt`` in clock d. It reads t - s in a clock t between them and
holds after d.

The handover words on ``m_ho_*`` are not cleared by a start and hold the last
record, issued or dropped.

``rst_n`` stops a search at once and clears every status bit, result, the
touched flag, the sample counter, the count of clocks since the last sample
and the slip. The capture RAM is not reset, and no capture word is read in a
search before the same search has written it. No APB transfer completes while
``rst_n`` is low, so the first access after reset sees the reset values.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``smp_valid``, ``smp_data``
     - in
     - 1, 2
     - live samples from the time base
   * - ``tick``
     - in
     - 48
     - T of the current clock
   * - ``tstep_stb``, ``tstep_ticks``
     - in
     - 1, 32
     - time step from the time base, moves the handover start tick
   * - ``aid_valid``, ``carr_aid``, ``code_aid``
     - in
     - 1, 32, 32
     - steering aid words, as the tracking bank takes them
   * - ``acq_start``, ``acq_abort``
     - in
     - 1
     - commands, one clock each
   * - ``cfg_ch``, ``cfg_scale``, ``cfg_attempts``, ``cfg_handover``
     - in
     - 4, 3, 3, 1
     - ``ACQ_CFG`` fields
   * - ``cfg_if``, ``cfg_dopp``
     - in
     - 32
     - ``ACQ_IF``, ``ACQ_DOPP``
   * - ``cfg_ratio``, ``cfg_dwell``
     - in
     - 16
     - ``ACQ_RATIO``, ``ACQ_DWELL``
   * - ``m_code_rd``, ``m_code_addr``
     - out
     - 1, 9
     - code read request to the acquisition port of the arbiter
   * - ``m_code_rvalid``, ``m_code_rdata``
     - in
     - 1, 32
     - code read data
   * - ``ch_enable``
     - in
     - 12
     - ``CH_CTRL.ENABLE`` of every channel, as the tracking bank takes it
   * - ``host_start_valid``, ``host_start_ch``
     - in
     - 1, 4
     - host start to the tracking bank (``s_start_valid``, ``s_start_ch``)
   * - ``host_code_wr``, ``host_code_addr``
     - in
     - 1, 9
     - host code write to the tracking bank (``s_code_wr``, ``s_code_addr``)
   * - ``m_ho_valid``, ``m_ho_ch``
     - out
     - 1, 4
     - handover record strobe and channel
   * - ``m_ho_carr``, ``m_ho_code``, ``m_ho_chip``, ``m_ho_frac``
     - out
     - 32, 32, 10, 32
     - handover words and code phase; they hold until the next record
   * - ``m_ho_tx_tick``, ``m_ho_tick``
     - out
     - 48
     - handover transmit-epoch tick and start tick
   * - ``ho_drop_evt``
     - out
     - 12
     - handover dropped for a touched target, the target channel's bit for one clock
   * - ``done_evt``
     - out
     - 1
     - end of a search
   * - ``stat_busy``, ``stat_done``, ``stat_detected``, ``stat_aborted``, ``stat_handover``, ``stat_refused``, ``stat_ho_drop``
     - out
     - 1
     - ``ACQ_STATUS`` bits
   * - ``stat_attempts``, ``stat_state``
     - out
     - 3, 2
     - attempts begun in this search; state (0 idle, 1 capture, 2 search, 3 dwell)
   * - ``res_peak``, ``res_second``
     - out
     - 25
     - P and Q of the last main search
   * - ``res_peak_phase``, ``res_peak_bin``
     - out
     - 11, 5
     - phase and bin of P
   * - ``res_noise``
     - out
     - 48
     - noise sum of the last main search
   * - ``res_dwell_peak``, ``res_dwell_phase``, ``res_dwell_bin``
     - out
     - 25, 11, 6
     - V of the last dwell, its phase and its bin (two's complement, -1 to ``BINS``)
   * - ``res_capt_tick``
     - out
     - 48
     - tick of the first sample of the last capture
   * - ``res_clocks``
     - out
     - 32
     - clocks of the last search

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mw_acq``
     - the unit: wiring, capture RAM, the multiplexing of its port
   * - ``mw_acq_ctrl``
     - start, abort, attempts, main search and dwell sequence, capture requests, slip, propagation start, status
   * - ``mw_acq_pass``
     - pass issue for the main search and the dwell, noise and peak clears
   * - ``mw_acq_decide``
     - attempt results, the shared multiplier and the compares of the peak and dwell tests, peak and low Doppler
   * - ``mw_acq_handover``
     - handover sample, time-step shift, propagation operands, touched flag and handover record
   * - ``mw_acq_front``
     - carrier NCO, rotation, decimator, quantizer
   * - ``mw_acq_capture``
     - capture words, first tick, aid copies and latch, sample counter, sample spacing
   * - ``mw_acq_code``
     - code word reads and the local code register
   * - ``mw_acq_search``
     - pass sequencing of the code taps, wipe, correlators and capture reads
   * - ``mw_acq_noncoh``
     - holding bank, squarer, noncoherent cells, bin maxima, noise sum
   * - ``mw_acq_peak``
     - peak tracker
   * - ``mw_acq_prop``
     - phase propagation, modulo-1,023 fold, handover words
   * - ``mw_acq_rotation``
     - the 16-entry rotation table, shared by the front end and the wipe

Timing
------

The clock counts below are those of the RTL at the defaults.

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
   * - capture
     - 8 S input samples, 327,360 clocks at the nominal cadence
   * - pass
     - 128 + S (8,312) from the clock in which a pass is taken to the first
       clock in which the next pass can be taken. Sample n is summed 129 + n
       clocks, and millisecond m is dumped 129 + 2,046 (m + 1) clocks, after
       the clock in which the pass is taken. The cells of a dump are written 5
       to 132 clocks after it, and the maxima of the last pass of a group are
       streamed 6 to 133 clocks after its last dump.
   * - main search
     - ``GROUPS`` ``BINS`` (128 + S) + 134 (2,792,966) from the clock in which
       the first pass is taken to the clock in which the peak is final, with
       every pass taken in the first clock it can be. With fewer than 16
       groups the last phase is that of correlator 127, which adds 2.
   * - dwell
     - the capture request in the clock after the peak decision, the dwell
       capture, and 25,108 clocks from the clock of its last sample to the dwell
       decision (three passes and 172 clocks)
   * - attempt
     - the main capture, 2,792,980 clocks from the clock of its last sample to
       the peak decision (336 passes and 148 clocks), and the dwell when the
       peak test passes. A failed decision requests the next capture in the
       clock after it.
   * - whole search
     - the first capture request in the clock after the accepted start and the
       attempts back to back. ``done_evt`` comes in the clock after the last
       decision (a failing handover sample included), or with a handover or its
       drop 29 clocks after the handover sample. One
       attempt with a handover takes 3,472,840 clocks (42.4 ms) at the nominal
       cadence, give or take a few clocks with the phase of the samples.
