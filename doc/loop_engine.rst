Loop engine
===========

The loop engine closes the carrier and code loops of all tracking channels.
It serves one channel dump at a time on a shared datapath (one pipelined
multiplier, one iterative CORDIC and the shared iterative divider), keeps
each channel's loop state in its own flops, and returns a new carrier word
and code word to the tracking bank. For each channel it also keeps a phase-lock
detector, a C/N0 estimate and the bit synchronizer, and it writes navigation-bit
records or raw 1 ms records to the dump FIFO.

The carrier loop is a third-order PLL with a Costas two-quadrant arctangent
discriminator, assisted by an FLL (first or second order, by its gains) until
phase lock is declared. A channel pulls in through four modes: a wide FLL with
a four-quadrant discriminator alone, a narrow FLL with the two-quadrant
discriminator together with the PLL, a trial of a wider second-order PLL
alone, and phase lock.
The code loop is a first-order DLL with a normalized early-minus-late envelope
discriminator, aided by the carrier loop's frequency change divided by 1540.

Every rule below is exact. Integer division written as ``floor(x / y)``
rounds towards minus infinity, ``x >>> s`` is ``floor(x / 2^s)``, and ``sat``
clamps to the stated range. No rounding of this chapter is half away from
zero except the constant tables, whose values are listed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``dump_pending``
     - in
     - NCH
     - bit c set while channel c holds a dump
   * - ``m_dump_sel``
     - out
     - 4
     - channel whose dump register the bank shows in the next clock
   * - ``m_dump_ack``
     - out
     - 1
     - clears ``dump_pending`` of ``m_dump_sel``
   * - ``m_dump_ie`` to ``m_dump_ql``
     - in
     - 18 each
     - early, prompt and late correlator sums, two's complement
   * - ``m_dump_tx_tick``
     - in
     - 48
     - transmit-epoch tick of the dump
   * - ``m_dump_gen``
     - in
     - 4
     - generation the dump was taken in
   * - ``m_dump_first``
     - in
     - 1
     - first dump of the generation
   * - ``m_dump_init_carr``, ``m_dump_init_code``
     - in
     - 32 each
     - words of the generation's init record, aid excluded
   * - ``m_upd_valid``, ``m_upd_ch``, ``m_upd_gen``
     - out
     - 1, 4, 4
     - update strobe, its channel and generation
   * - ``m_upd_carr``, ``m_upd_code``
     - out
     - 32 each
     - new carrier and code words, aid excluded
   * - ``ch_gen``
     - in
     - 4 NCH
     - current generation of each channel
   * - ``cfg_*``
     - in
     - 32 each, ``cfg_nav_raw`` NCH
     - register values (``PLL_K1`` to ``NAV_RAW``)
   * - ``m_rec_valid``, ``m_rec_first``, ``m_rec_data``
     - out
     - 1, 1, 32
     - record words to the dump FIFO
   * - ``ch_lock``, ``ch_fll``, ``ch_bitsync``
     - out
     - NCH each
     - phase lock, FLL assist active (wide or narrow mode), bit sync
   * - ``ch_cn0``
     - out
     - 16 NCH
     - C/N0 in 0.1 dB-Hz
   * - ``lock_lost_evt``
     - out
     - NCH
     - one-clock pulse when a channel loses phase lock

NCH is a parameter of the module, 12 in the shipped build. A reduced build
(the formal harness uses three channels) keeps every other width.

Dump service
------------

The engine serves dumps in round-robin order, one dump at a time. After reset
the search starts at channel 0. In each idle clock the engine looks at the
``dump_pending`` bits of that same clock and takes the first channel with its
bit set, looking from the search start upwards and wrapping after NCH - 1. The
next clock is the selection clock. The search start then moves to the channel
after the one taken, whether its dump is processed or dropped. The engine is
idle from the first clock after reset, in the clock after a capture clock that
drops its dump, in the clock after a commit clock that drops its result, in
the 22nd clock after a commit clock that sends an update, and in every clock
after an idle clock in which no bit was set.

A service runs as follows:

1. Selection clock: ``m_dump_sel`` changes to the channel c taken.
2. Capture clock (the next one): ``m_dump_ack`` is high with ``m_dump_sel`` = c
   and the engine captures every ``m_dump_*`` value, together with the
   ``cfg_*`` inputs, whose values of this clock serve the whole service. If
   ``m_dump_gen`` differs from ``ch_gen[c]`` in this clock, the dump is
   dropped. Nothing else of the service happens and the engine is idle in the
   next clock. The acknowledge is given even when a start or an enable clear
   of c has cleared ``dump_pending[c]`` since the idle clock. The dump shown
   is then of an earlier generation and is dropped by this test.
3. Processing, with the steps of the next sections. The channel's stored state
   is read first (not at all when the dump seeds it).
4. Commit clock: if ``ch_gen[c]`` has not changed in any clock from the
   clock after the capture clock up to and including the commit clock, the
   engine writes channel c's new state and raises ``m_upd_valid`` for one
   clock with ``m_upd_ch`` = c, ``m_upd_gen`` = the dump's generation and the
   two words. ``lock_lost_evt[c]`` pulses in the same clock if lock was lost.
   Otherwise the result is dropped: no state is written, and no update, event
   or record is sent, also when 16 changes have brought ``ch_gen[c]`` back to
   the dump's generation. A start of c accepted by the tracking bank in the
   capture clock itself is such a change, because ``ch_gen[c]`` shows it from
   the next clock. After an update the new state is written back in the 21
   clocks that follow the commit clock.
5. Record clocks: a record of this dump, if any, follows from the clock after
   the commit clock, one word a clock with no gap.

The commit clock is the 215th clock after the capture clock for every dump,
because every step of the processing runs for a fixed number of clocks. The
last record word follows at most 8 clocks later, so a service stays well
inside the budget of 400 clocks from the capture clock to its last record
word, and twelve dumps that arrive together are all served within 4,800
clocks (236 clocks a dump, write-back included).

``m_dump_sel`` resets to 0 and holds its value between services. Only channel
c's state is read and written during c's service.

Here ``ch_gen[c]`` changes in a clock when it differs from its value in the
previous clock. The tracking bank advances it for every start and enable
clear of c, so it changes in the clock after the bank accepts the start or
sees the enable cleared.

The outputs ``ch_lock``, ``ch_fll``, ``ch_bitsync`` and ``ch_cn0`` show each
channel's stored state while ``valid`` is set. They change in the clock after
a commit. Every change of ``ch_gen[c]`` clears ``valid`` of channel c at the
end of the clock in which it changes, and the outputs of c read 0 from that
clock on until the clock after the commit of the first update of c, however
many changes went by. They also read 0 from reset until the channel's first
update.

Channel state
-------------

.. list-table::
   :header-rows: 1

   * - Name
     - Format
     - Meaning
   * - ``valid``, ``gen``
     - 1, 4 bits
     - state written for the channel's current generation, and the generation
       it was written for
   * - ``init_carr``, ``init_code``
     - 32-bit unsigned
     - init-record words taken at seeding
   * - ``a``
     - 48-bit signed, 24 fractional bits
     - second PLL integrator, carrier-word LSBs per dump
   * - ``f``
     - 48-bit signed, 24 fractional bits
     - frequency integrator, carrier-word LSBs
   * - ``rem``
     - 11-bit unsigned, 0 to 1539
     - remainder of the carrier-aiding division
   * - ``dfrac``
     - 24-bit unsigned, all fractional
     - DLL fraction carried forward, code-word LSBs
   * - ``ip_prev``, ``qp_prev``, ``prev_valid``
     - 18-bit signed, 1 bit
     - prompt of the previous dump of this generation
   * - ``li``, ``lq``
     - 26-bit unsigned, 8 fractional bits
     - filtered prompt magnitudes of the lock detector
   * - ``lcount``, ``mode``
     - 8-bit unsigned, 2 bits
     - count of the lock detector or of the wide FLL's settle test, and the
       carrier loop mode: 0 wide, 1 narrow, 2 trial, 3 locked
   * - ``ocount``
     - 3-bit unsigned
     - readings beyond a quarter cycle in a row outside the wide mode
   * - ``ms``
     - 5-bit, 0 to 19
     - dump index modulo 20
   * - ``hist[0..19]``, ``hmax``, ``hbin``
     - 8-bit unsigned each, 8 bits, 5 bits
     - bit-edge histogram, running maximum and its bin
   * - ``bitsync``
     - 1 bit
     - bit sync declared; the bit edge is then ``hbin``
   * - ``nav_i``, ``nav_q``, ``nav_on``
     - 23-bit signed each, 1 bit
     - prompt sums of the current bit
   * - ``si``, ``sq``, ``w``, ``blk_ok``
     - 17-bit signed, 17-bit signed, 27-bit unsigned, 1 bit
     - sums of the C/N0 block in progress
   * - ``nblk``, ``nb``, ``wb``
     - 8-bit, 31-bit, 27-bit unsigned
     - blocks in the window, narrowband and wideband power sums
   * - ``cn0``
     - 16-bit unsigned
     - last estimate, 0.1 dB-Hz
   * - ``txl``
     - 8-bit unsigned
     - ``m_dump_tx_tick`` bits 7:0 of the last dump processed

A commit sets ``valid``. Reset clears it for every channel, and every change
of ``ch_gen[c]`` clears it for channel c. The rest of the state is not reset,
because a channel is always seeded before its state is used.

Seeding
~~~~~~~

A dump seeds its channel's state before it is processed when
``m_dump_first`` is set, when ``valid`` is 0, or when ``gen`` differs from
``m_dump_gen``. Seeding sets ``valid`` = 1, ``gen`` = ``m_dump_gen``,
``init_carr`` = ``m_dump_init_carr`` and ``init_code`` = ``m_dump_init_code``,
sets ``blk_ok`` to 1 and clears every other state value. The seeded dump is
then processed like any other. It has no previous prompt. Because every
change of ``ch_gen[c]`` clears ``valid``, the first dump served for c after a
start or an enable clear always seeds.

Output words
~~~~~~~~~~~~

The words exclude the steering aid, like the init words they start from::

    m_upd_carr = (init_carr + cw) mod 2^32
    m_upd_code = (init_code + q + di) mod 2^32

with the carrier frequency step ``cw``, the aiding quotient ``q`` and the DLL
step ``di`` defined below. At a seeded dump with zero discriminators the words
equal the init words.

Processing of a dump
--------------------

The steps below run in this order on the captured sums IE, QE, IP, QP, IL, QL
(18-bit signed) and on the state as it stood before the dump (after seeding
and the gap rule). ``mode`` and ``bitsync`` mean their values before the dump
throughout, and ``locked`` means ``mode`` = 3.

Gaps
~~~~

Consecutive dumps of a channel are one code period apart, so their transmit-epoch
ticks differ by 81,840 (176 modulo 2^8). A dump with ``prev_valid`` set whose
``m_dump_tx_tick`` bits 7:0 minus ``txl``, modulo 2^8, is not 176 follows a
gap: a dump lost to an overrun, or a transmit-epoch correction. Before such a
dump is processed, ``prev_valid``, ``ip_prev``, ``qp_prev``, the histogram,
``hmax``, ``hbin``, ``bitsync``, ``nav_i``, ``nav_q``, ``nav_on`` and
``blk_ok`` are cleared. The dump therefore has no previous prompt (no FLL
error and no histogram entry), the bit edge is searched for again, and the
C/N0 block in progress is dropped. Every other state value, ``ms`` included,
is kept. A gap of a multiple of 16 code periods with no correction is not
seen, and neither is a correction that is a multiple of 256 ticks.

CORDIC
~~~~~~

One vectoring CORDIC gives the arctangents and magnitudes. Its input is a pair
(x0, y0) of 22-bit signed values. If x0 < 0 both are negated (x0 = -2^21 gives
+2^21), so the result covers two quadrants. Registers x and y are 24-bit
signed and never overflow, z is 21-bit signed and starts at 0. Iterations
i = 0 to 15 each do::

    if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + A[i]
    else:       x, y, z = x - (y >>> i), y + (x >>> i), z - A[i]

using x and y from before the iteration. The angle table, round(atan(2^-i) /
(2 pi) 2^20), is:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - A[i]
     - 131072
     - 77376
     - 40884
     - 20753
     - 10417
     - 5213
     - 2607
     - 1304

.. list-table::
   :header-rows: 1

   * - i
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - A[i]
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5

The angle is the final z, with an LSB of 2^-20 cycle, within about +-0.25
cycle. The magnitude is the final x, which carries the CORDIC gain (about
1.6468) and is not corrected, because it cancels in the DLL ratio. When x0 and
y0 are both 0 the angle is forced to 0 and the magnitude is 0. When only x0 is
0 the iterations run as written and give about +0.25 cycle for y0 > 0 and
-0.25 cycle for y0 < 0.

Discriminators
~~~~~~~~~~~~~~

Costas phase error ``ep``: the angle of (16 IP, 16 QP).

FLL frequency error ``ef``: 0 if ``prev_valid`` is 0. Otherwise::

    cross = ip_prev * QP - qp_prev * IP
    dot   = ip_prev * IP + qp_prev * QP

Let s be the smallest integer s >= 0 for which both ``cross >>> s`` and
``dot >>> s`` lie in [-2^21, 2^21 - 1]. ``ef`` is the angle of
(``dot >>> s``, ``cross >>> s``), in 2^-20 cycle per dump. Its range is
+-0.25 cycle per dump (+-250 Hz).

The four-quadrant reading ``ef4`` takes the same angle over the whole cycle.
If ``dot`` < 0, ``ef4`` = ``ef`` - 2^19 when ``ef`` >= 0 and ``ef`` + 2^19
otherwise, and else ``ef4`` = ``ef``. Its range is +-0.5 cycle per dump
(+-500 Hz), and it is 0 when ``prev_valid`` is 0. In the wide mode
(``mode`` = 0) the FLL takes ``ef4`` in place of ``ef``. A data transition
between the two prompts turns ``ef4`` by half a cycle, which the FLL averages
out during the wide pull-in. The mode rules of every mode test ``ef4``
(section Phase-lock detector).

A positive ``ep`` or ``ef`` means the signal's carrier phase is ahead of the
replica's and the carrier word must increase. The prompt phasor IP + jQP
turns at the signal's carrier phase minus the replica's.

DLL discriminator ``d``: E is the magnitude of (16 IE, 16 QE) and L the
magnitude of (16 IL, 16 QL). If E + L = 0 then ``d`` = 0, otherwise::

    d = sign(E - L) * floor(|E - L| * 2^16 / (E + L))

which lies in [-2^16, 2^16] and is positive when the early envelope is
larger (the replica is late, so the code word must increase). The quotient
comes from the shared divider.

Gain registers and products
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``PLL_K1``, ``PLL_K2``, ``PLL_K3``, ``FLL_K1``, ``FLL_K2`` and ``DLL_K`` share
one format. Bits 15:0 hold an unsigned mantissa M and bits 20:16 a shift S.
The other bits are ignored. The gain product of an error e is::

    P(K, e) = floor(e * M * 2^8 / 2^S)

an exact integer in units of 2^-24 word LSB (below 2^44 in magnitude). A gain
of M 2^(8-S) therefore moves the word by M 2^(-16-S) LSB per error LSB. The
trial raises two PLL gains by b bits (b = 1 or 2)::

    P(K, e, b) = floor(e * M * 2^(8+b) / 2^S)

which stays below 2^46 in magnitude because ``ep`` lies within +-2^18.

Carrier filter
~~~~~~~~~~~~~~

The terms of each loop depend on the mode before the dump:

.. list-table::
   :header-rows: 1

   * - ``mode``
     - FLL terms pf1, pf2
     - PLL terms pk1, pk2, pk3
   * - 0 wide
     - P(FLL_K1, ef), P(FLL_K2, ef)
     - 0
   * - 1 narrow
     - P(FLL_K1, ef) >>> 1, P(FLL_K2, ef) >>> 1
     - P(PLL_K1, ep), P(PLL_K2, ep), P(PLL_K3, ep)
   * - 2 trial
     - 0
     - P(PLL_K1, ep, 1), P(PLL_K2, ep, 2), 0
   * - 3 locked
     - 0
     - P(PLL_K1, ep), P(PLL_K2, ep), P(PLL_K3, ep)

::

    a  = 0                                       if the dump starts a trial or
                                                 returns the channel to the wide mode
    a  = sat48(a + pk3 + pf2)                    otherwise
    f  = sat48(f + pk2 + pf1 + a)                (a as just updated)
    v  = sat48(f + pk1)
    cw = v >>> 24

``sat48`` clamps to [-2^47, 2^47 - 1] after the exact sum, so ``a`` and ``f``
saturate at +-2^23 word LSB (+-32 kHz) and never wrap. ``cw`` is a signed
integer in [-2^23, 2^23 - 1].

The PLL terms are held at 0 in the wide mode, because over an error of more
than a few tens of hertz the Costas discriminator sees the phase turn towards
the alias half a cycle per dump away and pulls the loop there. The narrow
FLL runs at half gain to leave less frequency noise at the hand-off.

Hand-off: when a trial starts, ``f`` keeps the frequency the FLL reached and
``a`` restarts from 0, because during the pull-in it holds the FLL's
transient rather than a Doppler rate. Kept, a rate of a few hundred Hz per
second drove the PLL out of lock within tens of milliseconds of the hand-off.
``a`` is cleared as well when a dump returns the channel to the wide mode
(a lock loss included), because the wide FLL with ``FLL_K2`` = 0 never changes
it. A rate of -50 Hz/s kept after a lock loss would move ``f`` by 0.05 Hz at
every dump, and by 500 Hz in 10 s without a signal. The FLL terms stop from
the next dump and return from the next dump after a failed trial or a return
to the wide mode.

During the trial the PLL is second order, with twice the natural frequency of
the configured loop: the proportional gain is doubled, the integral gain is
multiplied by four and the rate term is 0, so ``a`` stays at 0. The configured
third-order loop takes over at the dump after the one that declares lock, with
``a`` starting from 0. With the recommended gains the trial loop has a damping
ratio of 1.14 and a noise bandwidth of about 27 Hz (33.4 Hz with the two-dump
update delay), and its slower pole has a time constant of 42 ms. Section
Hand-off at low C/N0 gives the reason.

Carrier aiding
~~~~~~~~~~~~~~

The code Doppler is the carrier frequency change divided by 1540. The division
remainder is kept per channel in ``rem`` and added to the next dump's
numerator, so the quotients average exactly to ``cw`` / 1540::

    n   = cw + rem
    q   = floor(n / 1540)
    rem = n - 1540 q          (0 to 1539)

The quotient comes from the shared divider.

Code filter
~~~~~~~~~~~

The DLL is first order. Its step is carried forward with its fraction, so its
mean is exact as well::

    t     = P(DLL_K, d) + dfrac
    di    = t >>> 24
    dfrac = t - di 2^24       (0 to 2^24 - 1)

``di`` is below 2^20 in magnitude.

Phase-lock detector
~~~~~~~~~~~~~~~~~~~

``LOCK_CFG`` fields:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``ALPHA``
     - filter shift
   * - 11:4
     - ``RATIO``
     - unsigned, 4 fractional bits
   * - 19:12
     - ``N_LOCK``
     - passing dumps in a row of a trial that declare lock
   * - 27:20
     - ``N_LOSS``
     - failing dumps in a row that lose lock
   * - 31:28
     -
     - ignored

::

    li   = li + ((|IP| * 2^8 - li) >>> ALPHA)
    lq   = lq + ((|QP| * 2^8 - lq) >>> ALPHA)
    pass = (li >>> 8) * 16 > RATIO * (lq >>> 8)

The differences are taken exactly (signed) before the shift. The count and
the mode then change by the mode before the dump. In every rule below, a
dump that does not change the mode and is not named leaves ``lcount`` as it
was, and a mode change clears ``lcount``.

.. list-table::
   :header-rows: 1

   * - ``mode``
     - Passing dump
     - Failing dump
   * - 1 narrow
     - ``lcount`` + 1, and the trial starts (mode 2) when that is at least
       ``N_LOCK`` >>> 2
     - ``lcount`` cleared
   * - 2 trial
     - ``lcount`` + 1, and the dump declares phase lock (mode 3) when that is
       at least ``N_LOCK``
     - back to narrow (mode 1), with no event
   * - 3 locked
     - ``lcount`` cleared
     - ``lcount`` + 1, and lock is lost (mode 0) when that is at least
       ``N_LOSS``, with ``lock_lost_evt`` in the commit clock

The wide mode (0) ignores the detector and counts settled FLL readings
instead. After the frequency error ``ef4`` of the dump is known, and only if
``prev_valid`` is set, a reading with -2^17 < ``ef4`` < 2^17 (an eighth of a
cycle, 125 Hz) adds one to ``lcount`` and the mode becomes narrow when that is
at least 8. Any other reading clears ``lcount``. A seeded channel starts in the
wide mode.

In the other modes a run of readings beyond a quarter cycle returns the
channel to the wide mode. The rule applies after the detector's rules, to a
dump whose mode is not wide before the dump and after those rules, and only if
``prev_valid`` is set. A reading with -2^18 < ``ef4`` < 2^18 (250 Hz) clears
``ocount``. Any other reading adds one to ``ocount``, and when that is at
least 8 the mode becomes wide and ``lcount`` and ``ocount`` are cleared. The
return pulses ``lock_lost_evt`` in the commit clock only if the mode before the
dump was locked, and a lock declared by the same dump is not shown. A dump
without ``prev_valid`` keeps ``ocount``, and every change to the wide mode
clears it.

The rule is needed because the two-quadrant FLL and the Costas PLL both read
zero on the alias 500 Hz away and can hold it, while ``ef4`` reads about half
a cycle there. The limit is where the two-quadrant reading folds, so a narrow
channel that reads beyond it is already outside the narrow FLL's range. A data
transition turns ``ef4`` by half a cycle. On the signal it gives one reading
beyond the limit, and on the alias one within it, which clears the count.
Because a bit lasts 20 dumps, a channel on the alias at 45 dB-Hz returns within
8 to 16 dumps. A channel whose signal is gone reads beyond the limit at
half its dumps, and returns after about 500 dumps on average.

On the signal a return needs eight noise excursions in a row. A computation of
the rule for Gaussian prompts with 6 degrees rms of phase jitter and a data
transition every 20 dumps with a chance of one half gives about 2e-6 returns a
dump at an amplitude of 1.8 times the noise deviation of IP and 4e-7 at 2.0
times (4e7 dumps each), against the lock detector's 5e-6 and 4e-8 losses at
the same amplitudes. On the alias at 35 dB-Hz, with the 3.9 dB correlation
loss at 500 Hz, it gives 3e-2 to 4e-2 returns a dump, so the channel returns
well within the 62 dumps that the narrow mode and a trial take at least with
the recommended ``N_LOCK``. A limit of 125 Hz, the settle limit, gives 9e-4
and 4e-4 returns a dump on the signal at 1.8 and 2.0 times the noise, which
would lose a lock at 35 dB-Hz every few seconds. These rates were computed
outside the test suite and are not checked by a test. In a closed-loop run of
the Python model around the C channel model, outside the test suite, four
channels at 35 dB-Hz for 6,000 dumps each went through exactly the same mode
changes with the rule as without it, and the rule never fired. With a limit of
125 Hz the same run lost lock five times in 21,500 locked dumps.

Phase lock is declared only after the PLL has held the ratio test alone, in
its second-order trial form with the FLL terms stopped and ``a`` at 0, for
``N_LOCK`` dumps in a row. A hand-off that leaves the PLL too far off slips
within the trial, which then fails silently and returns to the narrow FLL. At
35 to 38 dB-Hz the narrow FLL leaves a frequency noise of several hertz,
enough for such slips, and a lock declared at the hand-off itself could be
lost again soon after.

With the recommended ``LOCK_CFG`` and no mean phase error, noise alone seldom
loses a lock. For Gaussian prompts with 6 degrees rms of phase jitter, a
computation of the filter and count above over 4,000 channels gives about
5e-6 losses per dump when the prompt amplitude is 1.8 times the noise
deviation of IP and about 4e-8 at 2.0 times. A channel at 35 dB-Hz has an
amplitude of about 1.8 to 2.0 times after the quantization and replica
losses, so it loses lock to noise about once in 10^5 to 10^7 dumps. A mean
phase error raises the rate steeply. At 2.0 times the noise a standing error
of 20 degrees gives about 3e-4 losses per dump, 30 degrees about 1e-2 and
40 degrees about 4e-2, so an error of 30 degrees or more held for a few
tens of dumps is likely to lose lock. These rates were computed outside the
test suite and are not checked by a test.

``ch_fll`` is ``valid`` and ``mode`` 0 or 1, and ``ch_lock`` is ``valid`` and
``mode`` 3. Both are clear during a trial, which lasts at most ``N_LOCK``
dumps. A failed trial returns to the narrow mode and sets ``ch_fll`` again
without an event, and a return to the wide mode from the narrow or trial mode
raises no event either. ``lock_lost_evt`` marks exactly the dumps that leave
the locked mode.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

The histogram is updated only when ``locked``, ``prev_valid`` and not
``bitsync``. The sign of a prompt is bit 17 of IP, so 0 counts as positive. If
the signs of IP and ``ip_prev`` differ::

    hist[ms] = hist[ms] + 1
    if hist[ms] > hmax:  hmax = hist[ms], hbin = ms
    if hmax >= BS_N:     bitsync = 1

``BS_N`` is ``CN0_CFG`` bits 15:8. A tie keeps the earlier bin. The counts
never exceed ``BS_N``, and an 8-bit count cannot overflow. Once set,
``bitsync`` stays until the next seeding, and the histogram no longer
changes. A bit then starts at each dump whose ``ms`` equals ``hbin``.

Navigation-bit sums
~~~~~~~~~~~~~~~~~~~

When ``bitsync`` holds: at a dump with ``ms`` = ``hbin`` the sums restart
(``nav_i`` = IP, ``nav_q`` = QP, ``nav_on`` = 1). At any other dump with
``nav_on`` set, IP and QP are added. At a dump with ``ms`` = (``hbin`` + 19)
mod 20 and ``nav_on`` set, the bit is complete and a navigation-bit record is
pushed (unless ``cfg_nav_raw[c]`` is set).

C/N0 estimator
~~~~~~~~~~~~~~

The estimator is the narrowband-wideband power ratio over blocks of 20 dumps.
``CN0_CFG`` fields: bits 2:0 ``WIN``, the window being 2^``WIN`` blocks, and
bits 15:8 ``BS_N`` (above). Other bits are ignored. Per dump::

    i = IP >>> 7,  q = QP >>> 7                 if IP >= 0
    i = -(IP >>> 7) - 1,  q = -(QP >>> 7) - 1   if IP < 0
    si = si + i,  sq = sq + q,  w = w + i*i + q*q

The sign of IP wipes the navigation bit from i and q, so a block that
straddles a bit edge keeps its narrowband power. Without it, every block that
held a data transition before bit sync read up to 20 dB low. In hardware the
negation is an inversion of the 11-bit values.

A block ends at a dump whose ``ms`` equals E, with E = (``hbin`` + 19) mod 20
when ``bitsync`` holds and E = 19 otherwise. At a block end, if ``blk_ok`` is
set::

    nb   = nb + ((si*si + sq*sq) >>> WIN)
    wb   = wb + (w >>> WIN)
    nblk = nblk + 1

Then, at every block end, ``si``, ``sq`` and ``w`` are cleared and ``blk_ok``
is set. If the dump declared bit sync, ``si``, ``sq`` and ``w`` are cleared
afterwards and ``blk_ok`` is cleared, so the block that straddles the
realignment is dropped.

When ``nblk`` is at least 2^``WIN`` after a block end, the estimate is formed
and ``nb``, ``wb`` and ``nblk`` are cleared (a smaller ``WIN`` written during a
window therefore ends it at the next block). Last, if the dump declared phase
lock, ``si``, ``sq``, ``w``, ``nb``, ``wb`` and ``nblk`` are cleared and
``blk_ok`` is cleared, so the window restarts when lock is declared. (A
window that held the pull-in read 14 to 18 dB low at 50 dB-Hz in
``loop_handover``.) ``cn0`` keeps its last estimate until the first window
after the declaration completes, 160 to 180 ms later with ``WIN`` = 3. The estimate is formed
from::

    num = nb - wb
    den = 20 wb - nb

If num <= 0, ``cn0`` = 0. Otherwise, if den <= 0, ``cn0`` = 65535. Otherwise
the divider gives Q = floor(num 2^16 / den), which is C/N0 times 1 ms in
16 fractional bits. If Q = 0, ``cn0`` = 0. Otherwise, with p the position of
Q's leading one (0 to 46) and m the five bits below it (Q shifted left to fill
them when p < 5)::

    cn0 = max(0, EXP[p] + MANT[m])

EXP[p] = 305 + round(100 (p - 16) log10 2) and MANT[m] = round(100 log10(1 +
(2m + 1) / 64)), rounded half away from zero. The 5 in EXP (0.5 dB) gives back
the correlation loss of the carrier table (0.47 dB), which is the replica's own
and not the signal's. The table is generated by ``rtl/gen/mw_cn0_table.py``:

.. list-table::
   :header-rows: 1

   * - p
     - EXP[p] for p, p+1, ... p+7
   * - 0
     - -177, -147, -116, -86, -56, -26, 4, 34
   * - 8
     - 64, 94, 124, 154, 185, 215, 245, 275
   * - 16
     - 305, 335, 365, 395, 425, 456, 486, 516
   * - 24
     - 546, 576, 606, 636, 666, 696, 726, 757
   * - 32
     - 787, 817, 847, 877, 907, 937, 967, 997
   * - 40
     - 1027, 1058, 1088, 1118, 1148, 1178, 1208, 1238

.. list-table::
   :header-rows: 1

   * - m
     - MANT[m] for m, m+1, ... m+7
   * - 0
     - 1, 2, 3, 5, 6, 7, 8, 9
   * - 8
     - 10, 11, 12, 13, 14, 15, 16, 17
   * - 16
     - 18, 19, 20, 21, 22, 22, 23, 24
   * - 24
     - 25, 25, 26, 27, 28, 28, 29, 30

``cn0`` is 0 from seeding until the first window completes. The input shift
of 7 keeps every sum inside its width.

With the recommended settings on a phase-locked channel, the mean of the
estimates lies within 3 dB below and 1 dB above the C/N0 of the signal at the
input of the 2-bit sampler, from 35 to 50 dB-Hz. Most of the shortfall is the
2-bit quantization (0.55 dB). ``loop_cn0``
checks this bound at 35, 40, 45 and 50 dB-Hz and ``loop_handover`` at 38 and
50 dB-Hz.

End of the dump
~~~~~~~~~~~~~~~

``ip_prev`` = IP, ``qp_prev`` = QP, ``prev_valid`` = 1, ``txl`` =
``m_dump_tx_tick`` bits 7:0, and ``ms`` = (``ms`` + 1) mod 20. ``ms`` counts
processed dumps, and the gap rule restarts bit synchronization wherever that
count and the code epochs part.

Records
-------

Every record starts with a header word whose type field is nonzero, so the
first word of a record is never 0.

.. list-table::
   :header-rows: 1

   * - Bits
     - Header field
   * - 31:28
     - type: 1 navigation bit, 2 raw 1 ms
   * - 27:24
     - channel
   * - 23:20
     - generation of the dump
   * - 19:16
     - words in the record, header included (4 or 8)
   * - 15:0
     - ``m_dump_tx_tick`` bits 47:32

.. list-table::
   :header-rows: 1

   * - Word
     - Navigation-bit record
     - Raw record
   * - 0
     - header
     - header
   * - 1
     - ``m_dump_tx_tick`` bits 31:0
     - ``m_dump_tx_tick`` bits 31:0
   * - 2
     - ``nav_i``, sign-extended
     - IE, sign-extended
   * - 3
     - ``nav_q``, sign-extended
     - QE
   * - 4
     -
     - IP
   * - 5
     -
     - QP
   * - 6
     -
     - IL
   * - 7
     -
     - QL

A navigation-bit record is pushed at the dump that completes a bit (its
``m_dump_tx_tick`` is that of the bit's 20th dump), for a channel whose
``cfg_nav_raw`` bit is 0. A raw record is pushed at every committed dump of a
channel whose ``cfg_nav_raw`` bit is 1. A dropped dump or result pushes
nothing. The FIFO takes one word a clock with ``m_rec_first`` on the header
and has no backpressure (it drops a whole record when it lacks room).

Recommended settings
--------------------

For 1 ms dumps, a 15 Hz third-order PLL (omega0 = Bn / 0.7845, coefficients
2.4, 1.1, 1), a first-order FLL of 6.7 Hz noise bandwidth (gain 4 Bn T =
0.0267) and a 1 Hz DLL with one chip between early and late:

.. list-table::
   :header-rows: 1

   * - Register
     - Value
     - S, M
     - Gain
   * - ``PLL_K1``
     - 0x0006_BC25
     - 6, 48165
     - 2.4 omega0
   * - ``PLL_K2``
     - 0x000D_D30D
     - 13, 54029
     - 1.1 omega0^2 T
   * - ``PLL_K3``
     - 0x0013_EAC9
     - 19, 60105
     - omega0^3 T^2
   * - ``FLL_K1``
     - 0x0007_DACE
     - 7, 56014
     - 1.414 omega0 T
   * - ``FLL_K2``
     - 0x0000_0000
     - 0, 0
     - none (first-order FLL)
   * - ``DLL_K``
     - 0x0006_8333
     - 6, 33587
     - 4 Bn
   * - ``LOCK_CFG``
     - 0x0143_2184
     - ``ALPHA`` 4, ``RATIO`` 1.5, ``N_LOCK`` 50, ``N_LOSS`` 20
     -
   * - ``CN0_CFG``
     - 0x0000_1403
     - ``WIN`` 3 (160 ms), ``BS_N`` 20
     -

The gains convert a phase error in cycles to Hz (PLL), a frequency error in
Hz to Hz per dump (FLL) and a code error in chips to chips per second (DLL),
with one carrier-word LSB = 16.368 MHz / 2^32 and one code-word LSB = 16.368
Mchip/s / 2^32. Other bandwidths scale M accordingly.

The FLL is first order because a second-order FLL overshoots a frequency step
by about 20%, and the phase-lock detector passes while the frequency sweeps
through the signal's. Lock was then declared with the frequency mid-transient
and lost again: with ``FLL_K2`` = 0x000D_BAD4, a start 37 Hz off at 50 dB-Hz
declared lock after 137 ms and lost it 20 ms later. A stationary receiver
sees Doppler rates below 1 Hz/s, which leave a first-order FLL less than
0.1 Hz behind.

Pull-in range
~~~~~~~~~~~~~

With the recommended settings, a channel started up to 400 Hz off the
signal's carrier (with the code within 0.13 chip) reaches phase lock by dump
700 and holds it with the carrier within 2 Hz, down to 38 dB-Hz. The range
covers the acquisition's half bin of 250 Hz and most of the way to the next
bin. It is checked in the closed loop by ``loop_handover`` (starts 37, 100
and 200 Hz off), ``loop_handover_edge`` (250 Hz off, both signs) and
``loop_pullin`` on three seeds (400 Hz off, both signs, and one start of
each sign drawn between 250 and 400 Hz), at 38 and 50 dB-Hz. Each requires
every channel locked at every dump from dump 700 to the end of the run, the
mean carrier of the last 200 dumps within 2 Hz of the signal and the C/N0
bound of the estimator. ``loop_handover_edge`` and ``loop_pullin`` run
2,000 dumps, so that their C/N0 mean at 38 dB-Hz spans about seven
windows.

Beyond 400 Hz the pull-in weakens. The four-quadrant discriminator folds at
500 Hz, and near that edge noise and the 1 ms correlation loss (3.9 dB at
500 Hz) fold more readings to the wrong side, so the mean reading falls to
zero. In ``loop_false_lock`` a start 480 Hz off at 38 dB-Hz was driven away
from the signal and never locked, while the same start at 50 dB-Hz locked.
A start on the alias itself, 500 Hz off, either pulls in or leaves the signal.
A handover from a neighbouring dwell bin (up to 750 Hz off) is outside the
range.

A false lock on the alias 500 Hz away cannot be declared from a handover. Phase lock needs
the narrow mode, which is entered only after eight four-quadrant readings in a
row within 125 Hz of zero, and a channel 500 Hz off reads about +-500 Hz. A
channel 250 to 500 Hz off reads within 125 Hz only on a data transition or on
a noise excursion of more than 125 Hz, so eight in a row do not occur. Once
narrow, the two-quadrant FLL pulls every error within 250 Hz to zero. The
PLL and the two-quadrant FLL, the parts of the loop that can hold the alias,
do not run in the wide mode, and a channel in any other mode that reads beyond
a quarter cycle for eight dumps returns to it (section Phase-lock detector). A
channel that loses its signal therefore returns to the wide mode, and one that
meets the signal near the alias leaves the alias before a trial can pass.

``loop_false_lock`` starts channels 500 and 480 Hz off, both signs, at 38 and
50 dB-Hz. ``loop_alias_step`` steps the carrier of eight narrow channels at
45 dB-Hz, so that their carrier words lie 480 to 520 Hz off, both signs.
``loop_blank`` blanks the signals of eight narrow channels at 40 dB-Hz for 400
dumps and brings six back on their carrier and two 480 to 520 Hz away, as if
their channel had drifted onto the alias. Every closed-loop test checks that no
dump with phase lock has its carrier word more than 250 Hz from the signal. In
``loop_alias_step`` and ``loop_blank`` a channel whose carrier word lies within
the 400 Hz pull-in range when the signal returns must hold phase lock from 700
dumps later and end within 2 Hz. In their last run (``make test``) no channel
locked off the signal. Four stepped channels and seven blanked channels,
one of them brought back near the alias, locked on the signal, and the other
five left it and wandered without lock. With the loop as it was before the
return to the wide mode, all eight stepped channels and both blanked channels
brought back near the alias locked on the alias.

A channel without signal wanders in the wide FLL. With the recommended
``FLL_K1`` each noise reading moves ``f`` by about 7.7 Hz rms, so after about
1 s without signal a channel is likely to lie outside the pull-in range when
the signal returns. The engine does not flag such a channel, and the host must
restart it.

Because the trial holds the PLL alone for ``N_LOCK`` dumps before lock is
declared, a trial that slips is not declared. The price is a longer and more
variable time to lock at 35 to 37 dB-Hz, where a trial that starts a few hertz
off fails and the FLL must bring the channel back.

Hand-off at low C/N0
~~~~~~~~~~~~~~~~~~~~

At 35 dB-Hz the narrow FLL hands over with ``f`` several hertz off the signal
(a median of about 3 Hz and a 90th percentile of about 8 Hz in the runs
below), because its discriminator is noisy at 1 ms and the ratio test cannot
see a slow phase turn within 12 dumps. The PLL holds the phase meanwhile with
a standing error that makes up the difference through its proportional term,
about 40 degrees for 5 Hz. The trial must pull this error in.

The configured third-order loop is poorly suited to that. It has a pair of
complex poles near 2.1 Hz with a damping ratio of about 0.22 (the roots of
s^3 + 2.4 omega0 s^2 + 1.1 omega0^2 s + omega0^3), and of about 0.19 at
35 dB-Hz, where the slope of the discriminator falls to about 0.8 of its
nominal value. Started from such a hand-off with ``a`` at 0, it rings with a
period of about 0.45 s. A trial of ``N_LOCK`` dumps can pass before the
second peak of the phase error, about 200 dumps after the hand-off, and at
35 dB-Hz a mean phase error of 30 to 50 degrees for a few tens of dumps is
enough to lose the lock (section Phase-lock detector). The trial's
second-order loop at twice the natural frequency pulls the error in without
overshoot, so the rate integrator starts, at the declaration, with little
error left to excite the ring.

A linear model of the loop with its two-dump update delay, started 5 Hz off
with the standing error and ``a`` at 0, gives these largest phase errors after
lock is declared at the 50th dump of the trial. The two figures are for the
nominal slope of the discriminator and for 0.8 of it.

.. list-table::
   :header-rows: 1

   * - Trial loop
     - Largest phase error after the declaration (degrees)
   * - third order, configured gains
     - 25.6, 34.3
   * - second order, configured gains
     - 29.0, 37.5
   * - third order, twice the natural frequency
     - 50.7, 68.5
   * - second order, twice the natural frequency (the design)
     - 7.8, 9.8

The table below compares the third-order trial (before) with the design
(after), closed around two signal models. The C channel-and-signal model, with
sharp chips and as it was before the offset of the carrier table and the code
dither over two samples, ran 12 channels per run (four each at 35, 36 and 37
dB-Hz) over 1,500 dumps, five seeded runs for each loop on the same seeds, so
every row has 20 starts. The dump-level model of ``dv/model/gen_loop.py``
(``Source``, with data bits, the update delay and the code held aligned, an
amplitude of 1 dB below the signal's C/N0 for the quantization and replica
losses) ran one channel per start over 2,500 dumps, with 100 starts per row
(150 after the change at 34 and 35 dB-Hz). Every start was drawn up to 150 Hz
off the signal. The lock time is the first dump with phase lock, and a loss is
any lock lost after it. The largest 20-dump mean of the phase error after lock
(dump-level model, 90th percentile over the starts) shows the ring. Both
models and the monitor were copies outside the test suite.

.. list-table::
   :header-rows: 1

   * - Model
     - C/N0 (dB-Hz)
     - Lock time, median and 90th percentile (dumps), before
     - After
     - Losses after lock, before
     - After
     - 20-dump phase error, 90th percentile (degrees), before
     - After
   * - C model
     - 35
     - 367, 524
     - 290, 449
     - 0 of 20
     - 0 of 20
     -
     -
   * - C model
     - 36
     - 288, 520
     - 268, 396
     - 0 of 20
     - 0 of 20
     -
     -
   * - C model
     - 37
     - 265, 355
     - 265, 354
     - 0 of 20
     - 0 of 20
     -
     -
   * - dump level
     - 34
     - 440, 759
     - 330, 635
     - 2 of 100
     - 1 of 150
     - 29.7
     - 28.2
   * - dump level
     - 35
     - 327, 502
     - 283, 420
     - 2 of 100
     - 1 of 150
     - 30.8
     - 27.6
   * - dump level
     - 36
     - 307, 426
     - 267, 390
     - 0 of 100
     - 0 of 100
     - 28.7
     - 24.4
   * - dump level
     - 37
     - 284, 361
     - 260, 325
     - 0 of 100
     - 0 of 100
     -
     - 21.9
   * - dump level
     - 38
     - 278, 335
     - 258, 329
     - 0 of 100
     - 0 of 100
     - 25.7
     - 19.1
   * - dump level
     - 45
     - 286, 320
     - 276, 315
     - 0 of 100
     - 0 of 100
     -
     - 15.7

The wider trial passes more of its trials (1.35 trials a lock at 35 dB-Hz in
the C model against 1.9, and 1.2 against 1.7 at 36 dB-Hz), so the lock comes
sooner. Losses are too rare in 20 starts to separate the two loops, and in the
dump-level model they fall from about 2% to under 1% at 34 and 35 dB-Hz. The
``multi_twelve`` channel at 35 dB-Hz, which lost its lock at 280.5 ms at the
second peak of the ring, keeps it with the design. With sharp chips it locked
at 114.6 ms and ``make multi-long`` raised no ``LOCK_LOST`` over its 100
epochs, where it raised two before. Through the 2.0 MHz front end it locks
after 250 ms, and no ``LOCK_LOST`` is raised either.

With the recommended settings, a channel at 35 to 37 dB-Hz started up to
150 Hz off reaches phase lock by dump 1,000 and keeps it. ``loop_weak`` and
``loop_weak_seed2`` to ``loop_weak_seed4`` check this in the closed loop with
two channels at each of 35, 36 and 37 dB-Hz over 3,000 dumps: every channel
locked at every dump from dump 1,000, no ``lock_lost_evt`` at any dump, the
carrier of the last 200 dumps within 2 Hz and the C/N0 bound from dump 1,200.
On their seeds the channels locked between dump 93 and dump 459. The seed of
``loop_weak_seed4`` is the one of seven on which the Python model with the
third-order trial lost a lock: a 35 dB-Hz channel locked at dump 630, lost the
lock at dump 652 and locked again only at dump 1,003.

Thermal noise
~~~~~~~~~~~~~

The PLL phase jitter and the pseudorange noise must lie within 20% of the
standard thermal-noise formulas. With C/N0 c in Hz, taken at the input of the
2-bit sampler less its quantization loss, the formulas are::

    sigma_PLL = (180 / pi) sqrt(Bn / c (1 + 1 / (2 T c)))        degrees
    sigma_DLL = sqrt(Bd D / (2 c) (1 + 2 / (T c (2 - D))))       chips

The DLL formula is the standard one of the noncoherent early-minus-late power
discriminator, although the engine normalizes the early-minus-late envelope.
The constants are those of the recommended settings and of the signal model:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Value
     - Meaning
   * - Bn
     - 15 Hz
     - PLL noise bandwidth as configured
   * - Bd
     - 1 Hz
     - DLL noise bandwidth as configured
   * - T
     - 1 ms
     - coherent integration (one dump)
   * - D
     - 1 chip
     - early-late spacing
   * - L
     - 0.55 dB
     - quantization loss, -10 log10((2 phi(0) + 4 phi(t))^2 / (1 + 16 Q(t))) for
       levels 1 and 3 and a threshold of t = 1 noise sigma, with phi the normal
       density and Q its tail probability
   * - metres a chip
     - 293.05 m
     - c / 1.023 MHz

``make noise-figure`` measures both on the loop engine RTL closed around the C
channel-and-signal model under Verilator, outside CI. Every C/N0 of 35, 38,
41, 44, 47 and 50 dB-Hz is run at a Doppler of 1,500 Hz and at 0.5 Hz, with
navigation data, for 100 s of receiver time each unless ``NOISE_SECONDS`` sets
another length. Every signal passes the 2.0 MHz front-end filter of the signal
model (Tracking bank, section Code bias at zero code Doppler). The filter
passes 0.837 to 0.856 of a code's power, depending on its number of chip
transitions, and each signal's amplitude is raised by that factor, so that the
stated C/N0 holds at the sampler input.

Two runs of six channels carry the twelve points. Channels of one Doppler keep
their code lag and carrier phase difference for the whole run, so a large
cross-correlation within the correlators' reach would add an interference that
only the data bits switch. They are therefore placed where the periodic
cross-correlation of their codes is -1/1023 at every lag from three chips
below to four chips above their code offset, taking chip n of one channel's
replica against chip n plus the offset of the other signal. The check
recomputes this for both runs and fails if any value within that reach
exceeds 1/1023. Each channel starts up to 5 Hz and 0.05 chip off.
The first 2 s of every channel are left out, which covers the FLL pull-in, the
hand-off and the DLL settling (time constant 0.25 s).

The jitter is measured against the truth of the signal model. After every dump
the carrier phase of the NCO for the next sample is compared with the signal's
carrier phase at that sample. The difference is taken modulo half a cycle, as
the Costas loop tracks, and its mean is removed. The pseudorange noise is the
standard deviation of the code NCO phase against the signal's code phase at
the same sample. A point passes when both lie within 20% of the formulas,
phase lock holds at every dump after the first 2 s and no half-cycle slip
occurs. ``dv/model/gen_noise.py`` writes the runs and checks them, and the
harness ``tb_loop_noise`` writes the errors of every dump.

The last run, ``make noise-figure``, gave these results on 98 s of every
channel (3,409 s on a shared machine). At that length a jitter figure resolves
about 1% and a code noise figure, with the 1 Hz DLL, about 5%.

.. list-table::
   :header-rows: 1

   * - C/N0 (dB-Hz)
     - Doppler (Hz)
     - PLL jitter (deg)
     - Formula (deg)
     - Ratio
     - Code noise (m)
     - Formula (m)
     - Ratio
     - Unlocked dumps
     - Result
   * - 35
     - 1,500
     - 5.82
     - 4.57
     - 1.27
     - 3.93
     - 5.15
     - 0.76
     - 0
     - fail
   * - 35
     - 0.5
     - 5.82
     - 4.57
     - 1.28
     - 3.98
     - 5.15
     - 0.77
     - 0
     - fail
   * - 38
     - 1,500
     - 3.77
     - 3.11
     - 1.21
     - 2.77
     - 3.24
     - 0.86
     - 0
     - fail
   * - 38
     - 0.5
     - 3.82
     - 3.11
     - 1.23
     - 2.66
     - 3.24
     - 0.82
     - 0
     - fail
   * - 41
     - 1,500
     - 2.53
     - 2.15
     - 1.17
     - 2.16
     - 2.14
     - 1.01
     - 0
     - pass
   * - 41
     - 0.5
     - 2.55
     - 2.15
     - 1.18
     - 2.10
     - 2.14
     - 0.98
     - 0
     - pass
   * - 44
     - 1,500
     - 1.77
     - 1.51
     - 1.17
     - 1.56
     - 1.45
     - 1.08
     - 0
     - pass
   * - 44
     - 0.5
     - 1.76
     - 1.51
     - 1.17
     - 1.50
     - 1.45
     - 1.03
     - 0
     - pass
   * - 47
     - 1,500
     - 1.22
     - 1.06
     - 1.15
     - 0.92
     - 1.01
     - 0.92
     - 0
     - pass
   * - 47
     - 0.5
     - 1.24
     - 1.06
     - 1.17
     - 0.98
     - 1.01
     - 0.97
     - 0
     - pass
   * - 50
     - 1,500
     - 0.87
     - 0.75
     - 1.16
     - 0.67
     - 0.71
     - 0.95
     - 0
     - pass
   * - 50
     - 0.5
     - 0.89
     - 0.75
     - 1.18
     - 0.69
     - 0.71
     - 0.97
     - 0
     - pass

At 1,500 Hz the jitter lies 1.15 to 1.27 times the formula. Four causes are
part of the design and of the front end, and together they give 1.15 at high
C/N0. An update governs the second code period after its dump, and with this
delay the configured PLL has a noise bandwidth of 16.5 Hz rather than 15 Hz
(the DLL 1.008 Hz), which raises the jitter by 5%. The carrier table with its
dither and offset correlates 0.505 dB below an ideal replica where the phase
sweeps the cycle within a dump (Tracking bank, section Carrier table offset),
which adds 6%. The sharp replica loses another 0.26 to 0.29 dB against the
band-limited chips, which adds 3%. At low C/N0 the two-quadrant arctangent of
a single dump is noisier than the squaring term of the formula allows, by 4.6%
at 38 dB-Hz and 7% at 35 dB-Hz (computed for the discriminator alone, with the
losses above), so the expected ratio there is 1.20 and 1.23. The measured
ratios lie 1.21 to 1.23 at 38 dB-Hz and 1.27 to 1.28 at 35 dB-Hz, at both
Dopplers, up to 0.05 above these, so those points miss by design and by a
remainder that has not been accounted for.

At 0.5 Hz the jitter lies 1.17 to 1.28 times the formula, as at 1,500 Hz.
Before the carrier table offset was built (Design review, section Third
review, finding V14), the PLL followed the table's bias and the jitter was
1.63 to 5.60 times the formula. With the offset in a copy of the C model, 10 s
runs still gave 7.39 degrees at 38 dB-Hz. That excess came from the placement
of the channels in the noise run itself, which took the cross-correlation at
the mirrored lag. At the real lags several pairs met -65/1023 or 63/1023, and
the 38 dB-Hz channel at 0.5 Hz met -53/1023 at its prompt from the 50 dB-Hz
channel of the same Doppler, whose amplitude is four times its own. Computed
from the prompt cross-correlations with the data bits of both signals through
the linear loop, this added 5.8, 2.9 and 0.8 degrees at 38, 44 and 50 dB-Hz,
which with a thermal part of 1.15 times the formula gives 6.9, 3.4 and
1.2 degrees against the 7.4, 3.4 and 1.2 degrees measured. The same
computation gives at most 0.5 degree for the channels at 1,500 Hz, whose
prompts met smaller values.

The cause was isolated with 10 s runs of the loop model closed around a copy
of the C model with the offset. The 38 dB-Hz channel at 0.5 Hz gave
3.62 degrees (1.17 times) alone, 7.28 degrees with only the other two 0.5 Hz
signals, and 3.79 degrees with only the three 1,500 Hz signals, whose
cross-correlation sweeps past it at about one chip a second. In every run
every dump after the first 2 s was taken in phase lock, where the FLL terms
are zero. The run alone also bounds what the dither at an IF of a quarter of
the sample rate, the carrier and code dither taken 16 samples apart from one
register, and the 2-bit quantizer can add near zero Doppler. Together they
added nothing beyond the value at 1,500 Hz, within the 5% that 8 s of data
resolve. The measurement takes the truth and the NCO phase at the same sample,
and a constant offset between them would only move the mean, which is removed.

The code noise at 1,500 Hz lies 0.76 to 1.08 times the formula. The DLL
divides the early-minus-late envelope by E + L, which at low C/N0 holds much
of the noise, so the discriminator's slope falls below its nominal 2 per chip:
to 1.19 at 38 dB-Hz and 0.77 at 35 dB-Hz. The DLL's bandwidth falls with it,
and the code noise falls below the formula. Computed for the discriminator
alone (its noise and slope, with the losses above), the expected ratio is 0.75
at 35 dB-Hz, 0.90 at 38 dB-Hz and 1.01 to 1.09 from 41 to 50 dB-Hz. The points
at 35 dB-Hz therefore miss low by design, at 1,500 Hz (0.76) and at 0.5 Hz
(0.77). Their DLL bandwidth is then about 0.4 Hz, so 98 s resolve their code
noise only to about 8%.

At 0.5 Hz the code noise lies 0.77 to 1.03 times the formula. The code dither
spans two samples (v = F[31:19] + 4 DK - 510), because with a dither of one
sample the code error near zero Doppler carried a sine at twice the Doppler.
The samples are real and the IF is a quarter of the sample rate, so once the
carrier is removed the signal's negative-frequency image lies at half the
sample rate. At zero code Doppler a chip lasts exactly 16 samples, so every
chip edge falls on the same sample parity, and the alternating sum of the
band-limited edge against a replica edge dithered over one sample adds up over
the 500 or so transitions of a period instead of cancelling. The early and
late correlators then took image terms of up to 5% of the signal with opposite
signs, which turn against the signal at twice the Doppler, and the DLL
followed them with a gain of 0.54 at 1 Hz. Computed from the band-limited
codes at the runs' code positions, the sine had an amplitude of 0.3 to 3.7 m,
depending on the edge position within a sample and on the code error, and not
on the C/N0. In 8 s runs of the 50 dB-Hz channel alone it was 1.78 m at
1.00 Hz (computed 1.85 m), and at a Doppler of 2.0 Hz it moved to 4.00 Hz and
fell to 0.63 m. With sharp chips the image terms do not add up and the line is
absent. A run of this figure with the one-sample dither, otherwise as above,
gave 1.78, 1.24 and 3.17 times the formula at 44, 47 and 50 dB-Hz and 0.5 Hz.

With the dither spread over two samples, the mean replica is the code smoothed
over two samples, which has a null at half the sample rate. The early and late
image terms become equal, so the normalized envelope discriminator cancels
them. Computed over three codes and eight edge positions, no line is left (up
to 4.31 m with one sample) and the prompt correlation falls by 0.03 dB. The
prompt's own image term still moves the carrier phase by up to 0.4 degree at
twice the Doppler.

The dither register shifts one bit a sample, so successive carrier dither
values share seven bits. The replica phase of each dump, computed from the
carrier table with the LFSR sequence of channel 0 over 400 dumps, scatters
from dump to dump by 0.21 degrees at 1,500 Hz and 0.18 degrees at 0.5 Hz,
against 0.15 and 0.13 degrees with independent uniform dither values, with the
same mean. A dump's own thermal phase error is 4.3 degrees at 50 dB-Hz, and
after the loop the difference is below 0.04 degrees, so the correlation does
not matter for these targets. A closed-loop run of the 38, 44 and 50 dB-Hz
scenario over its first 10 s, before the table offset, with the C model's
dither register stepped 24 times a sample instead, changed the jitter by 5% or
less and the code noise by 14% or less at every point, within the scatter of
8 s of data. That C model was a copy for the experiment only.

Implementation
--------------

The sequencer steps through each service on one 21 x 18 signed multiplier
with registered operands and product, a 56-bit accumulator added in 28-bit
limbs, the 16-iteration CORDIC and one ``mw_div_iter`` (48-bit numerator,
32-bit denominator). Every service runs the same steps: both FLL and C/N0
operations run even where their result is not used, so the service length
does not depend on the data. No path has more than one multiplier stage or one
carry chain of 32 bits. The channel state (672 bits a channel, 8,064 bits in
all) is held in a two-port RAM behind ``mw_ram_2p``, 256 words of 32 bits in
the shipped build, 21 words a channel filled exactly by the state, and
channel c at words 21 c to 21 c + 20. The flags ``valid``, the
generations and the values behind ``ch_lock``, ``ch_bitsync`` and ``ch_cn0``
are kept in flops. The state words are read only when ``valid`` is set in the
capture clock, which needs a commit since reset, so no RAM word is read before
it has been written. The engine keeps a registered copy of ``ch_gen`` to find
the clocks in which it changes, and a flag that marks the open service dropped
when its channel's generation changes after the capture clock.
``ocount`` is kept in flops as well (3 bits a channel), because the 21 words
have no room for it. A seeding dump ignores the stored count.

The sequencer holds the step register. Each part of the loop acts in its own
steps and holds its own fields of the channel state, which it loads at the
start of a service and returns for the write-back. The step codes are defined
once in ``mw_defs.vh``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mw_loop_engine``
     - dump service, state RAM read and write-back, commit, outputs
   * - ``mw_loop_seq``
     - per-dump step sequence, operands of the shared units, the shared divider, the NCO words
   * - ``mw_loop_disc``
     - envelopes, DLL ratio, cross and dot products, phase and frequency errors
   * - ``mw_loop_filter``
     - gain products, carrier filter, carrier aiding, code filter
   * - ``mw_loop_lock``
     - phase-lock detector
   * - ``mw_loop_bitsync``
     - bit synchronization and navigation-bit sums
   * - ``mw_loop_cn0``
     - C/N0 estimator
   * - ``mw_loop_cordic``
     - vectoring CORDIC
   * - ``mw_loop_mul``
     - pipelined multiplier
   * - ``mw_loop_record``
     - record words to the dump FIFO
   * - ``mw_cn0_table``
     - C/N0 tables, generated

Checks and proof
----------------

The bound checker ``mw_loop_engine_chk`` asserts, as concurrent properties,
that an acknowledge goes only to a pending channel, or to one whose bit a
generation change cleared after the idle clock (its dump is then of another
generation), and only when no fresh service is open, that every update
carries the served channel and the dump's generation, that generation is
still current and the channel's ``ch_gen`` has not changed since the capture
clock, that an open fresh service is updated within 400 clocks of its capture
clock, that channel state is written only for the channel of the update, that
the state RAM is read only for a channel updated since its last generation
change, that ``ch_lock``, ``ch_fll``, ``ch_bitsync`` and ``ch_cn0`` read 0
from a generation change until the channel's next update, and that records
follow their update with contiguous words of the length in their header,
within the 400-clock budget.

The SymbiYosys proof ``loop_update`` runs the engine with three channels
against a model of the bank in which every channel's init carrier word is
its own tag. The bank model keeps a pending dump across a restart, which
leaves the engine more cases than the tracking bank does. The harness writes
the same properties as immediate assertions, with any restart from the
capture clock on counted as a change even when 16 restarts bring the
generation back, and adds that a channel's stored state always carries its
own tag, so a channel is never updated with another's state. The proof
``identity`` shows the channel and generation properties unbounded
(property-directed reachability, no depth). The proof ``timing`` shows the
400-clock bound, together with the same properties, unbounded by
k-induction at depth 4. Because the sequence is a fixed schedule, its
harness adds the clock count since the capture clock in every step as
invariants (the commit clock is the 215th), and these invariants are proved
with the rest. Both pass when sby runs them from their own folder, as
``make formal`` does.

The bound checker ``mw_loop_filter_chk`` asserts that the rate and frequency
integrators take the saturated exact sum of their addends, clamped to [-2^47,
2^47 - 1], that the rate integrator is cleared at the hand-off and at a return
to the wide mode, that the rate product is 0 during a trial, and that the DLL
step fits its 21 bits. The bound checker
``mw_loop_lock_chk`` asserts the return to the wide mode: a reading beyond a
quarter cycle outside the wide mode adds one to ``ocount`` and keeps the mode,
one within it clears ``ocount``, a dump without a reading keeps it, the eighth
returns the channel to the wide mode with ``lcount`` and ``ocount`` cleared,
``ocount`` is 0 in the wide mode, and ``lock_lost_evt`` comes only from the
locked mode. The rule has no proof of its own. It is checked in simulation by
this checker and by ``loop_modes``, which compares every update with the model
while prompts turn at chosen rates. The SymbiYosys proof ``loop_windup`` shows
the filter checker's properties of ``mw_loop_filter`` alone, with every gain
product, shift, channel state, mode, hand-off flag and return flag free: each
two-clock addition of the accumulator is exact, ``a`` and ``f`` equal the
saturated accumulator after their steps, and the DLL step and fraction are the
exact split of their sum (for a DLL product within the discriminator's range).
The harness steps the filter through only its own 28 steps of a service, in
the engine's order, because the other steps leave it unchanged. The proof is a
bounded model check of depth 32, which covers a whole service from any
register contents, and because a service loads every register it uses before
using it, that service stands for every service.
