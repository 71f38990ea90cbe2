Interface specification
=======================

Moonwort has one clock and one synchronous reset. Every port, register and
inter-unit signal below is given in that clock. Shared widths, fields,
addresses and reset values are defined once in ``rtl/mw_defs.vh``, and the
names here are the names used there without the ``MW_`` prefix. The
arithmetic of each unit is given in its own chapter (Time base and PPS,
Acquisition, Tracking bank, Loop engine, Time solution, Disciplining loop).

Clock and reset
---------------

``clk`` runs at 81.84 MHz. One clock is one tick, 1e12 / 81.84e6 ps
(12,218.963831867 ps). A sample arrives every five clocks, so
a chip is 16 samples or 80 ticks and a 1 ms code period is 16,368 samples or
81,840 ticks.

``rst_n`` is synchronous and active low. It clears every control register and
every register listed below to its reset value. RAM contents are not reset,
and no RAM word is read before it has been written since reset (valid bits
are kept in flops). While ``rst_n`` is low:

* ``s_apb_pready`` is low, so no APB transfer completes,
* ``s_sample_valid`` is ignored,
* ``irq`` is low,
* ``pps`` and ``m_spi_sclk`` are low and ``m_spi_cs_n`` is high from the
  clock after the first clock edge that samples ``rst_n`` low, because they
  come straight from registers.

The first clock after ``rst_n`` returns high accepts an APB transfer and a
sample. There is no other reset domain. A channel's enable bit is a soft
reset of that channel only (see Tracking bank).

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 81.84 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_sample_valid``
     - in
     - 1
     - sample strobe, nominally one clock in five
   * - ``s_sample_data``
     - in
     - 2
     - bit 1 sign (1 is negative), bit 0 magnitude (1 is 3); values +1, +3, -1, -3
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB3 control
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address; bits 1:0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, valid while ``s_apb_pready`` is high in the access phase
   * - ``s_apb_pready``
     - out
     - 1
     - transfer complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response, valid with ``s_apb_pready``
   * - ``irq``
     - out
     - 1
     - level interrupt, active high, registered
   * - ``m_spi_sclk``, ``m_spi_mosi``, ``m_spi_cs_n``
     - out
     - 1
     - DAC port, registered
   * - ``pps``
     - out
     - 1
     - pulse output, registered

Samples
~~~~~~~

A sample is taken in every clock where ``s_sample_valid`` is high. Samples
are expected exactly five clocks apart. A sample that arrives any other number
of clocks after the previous one sets the sticky ``CADENCE`` interrupt status
bit. It is still used, except that the tracking bank ignores a sample that
arrives in the clock right after a sample it used. The first sample after
reset or after ``CTRL.RUN`` is never a cadence error, even when the tracking
bank ignores it.

The channels advance once per sample that the tracking bank uses, so they
follow the signal only while it uses exactly one sample in every five-clock
slot. Every running channel, and every channel waiting for its start tick,
is marked lagged at a sample that the bank ignores and at a used sample that
does not come exactly five clocks after the previous used sample, because the
start record of a waiting channel was made for the slots as they stood. A
sample off the slots before the start is accepted is seen only through
``CADENCE``. The first used sample after reset is not checked, and
``CTRL.RUN`` does not change the rule, so the first sample after ``CTRL.RUN``
can mark channels although it is no cadence error. A channel whose start
sample, the first sample it processes after a start, comes five clocks or
more after its start tick has missed a slot before it began and is marked at
that sample. The mark shows as ``CH_STATUS`` bit 14 from the second clock
after the ``s_sample_valid`` clock of the sample, and no epoch latch of the
channel taken at or after that sample is valid, so the time solution no
longer measures the channel. A solve already under way may still read the
valid latch taken before that sample. An accepted start of the channel, or
clearing its ``CH_CTRL.ENABLE``, removes the mark. The mark raises no
interrupt of its own (Tracking bank, section Missed samples).

APB
~~~

The port follows APB3. A transfer is a setup clock (``psel`` high,
``penable`` low) followed by one or more access clocks (``psel`` and
``penable`` high) that end with ``pready`` high. Every register answers in the
first access clock (no wait state) except the code RAM window, whose reads
wait for the RAM arbiter (at most 16 access clocks) and whose writes take no
wait state.

The block takes a transfer in its setup clock. Read data, and every side
effect of a read (a FIFO pop, a snapshot, a code RAM request), are taken in
that clock, so a read returns the value of the setup clock and ``prdata``
changes only in reset or in a clock with ``pready`` high. A write takes
effect at the end of the access clock that completes it, so its new value is
seen from the next clock. A channel command, an acquisition command, ``CTRL.RUN``, a prediction
staging write and a code RAM write are passed to their unit in that completing clock. A transfer whose
setup clock fell in reset is taken in its first access clock after reset and
completes one clock later.

``pslverr`` is high with ``pready`` for an address that is not mapped, for a
write to a read-only register, for a read of a write-only register and for a
``PERIOD`` write outside the range. Such a transfer changes nothing and has
no side effect. Reserved addresses are unmapped. They include 0x0564 to 0x05FC
after the acquisition registers, window offsets above 0x58, the windows of
channels 12 to 15 (0x1C00 to 0x1FFC) and 0x4600 to 0x4FFC.

Read-only values that hold more than 32 bits are read as a low and a high
word. Reading the low word captures the rest of the value in a snapshot of its
own, and reading the high word returns that snapshot. Each such register
(``TICK``, ``EDGE``, ``INTEG``, ``DRIFT``, ``BAVG``, ``RATE``, ``RAW_BIAS``,
``BIAS``, ``TOFFS``, ``SOL_TICK``, ``ACQ_NOISE``, ``ACQ_CAPT``,
``ACQ_HO_START``, ``ACQ_HO_TX`` and each channel's ``RESID``) has its own
snapshot, which is 0 after reset. Read-write multi-word registers
(``START``, ``PRESET``, ``INIT_TX``, ``INIT_START``, ``PRED_C0``,
``PRED_TREF``) have no snapshot. Each word is read as it stands and written on
its own.

Event status bits in ``IRQ_STATUS`` are set by the hardware and cleared by
writing one. If an event and a clearing write meet in one clock, the bit stays
set. An event is seen in ``IRQ_STATUS`` from the clock after it. ``irq`` is
the OR of the status bits that are enabled in ``IRQ_ENABLE``, registered from
the values being written, so in every clock out of reset ``irq`` equals the
OR of ``IRQ_STATUS`` and ``IRQ_ENABLE`` as they read in that clock.

DAC port
~~~~~~~~

The DAC port is an SPI master in mode 0. ``m_spi_sclk`` idles low, ``m_spi_mosi``
changes after the falling edge and is sampled by the DAC on the rising edge,
most significant bit first. A frame is 24 bits with ``m_spi_cs_n`` low: the
4-bit command ``SPI_CFG.CMD`` and then the 20-bit DAC word. Each half period of
``m_spi_sclk`` lasts ``SPI_CFG.DIV`` clocks (minimum 1; a value of 0 acts
as 1). ``m_spi_cs_n`` falls one half period before the first rising edge and
rises one half period after the last falling edge, and stays high for at least
one half period between frames. The DAC output changes when ``m_spi_cs_n``
rises.

A new word that arrives while a frame is being sent is held as pending, and
a later word replaces it. When the frame ends, the pending word starts the
next frame. The steering aid always follows the word actually sent.

PPS
~~~

``pps`` is high in exactly the clocks whose tick count T is the edge tick up to
the edge tick plus the active width minus one. The active width is
``WIDTH`` ticks, limited to half the period that follows the edge (the one
copied at it). The edge tick and its correction
are posted to ``EDGE_LO``, ``EDGE_HI`` and ``CORR_PS`` with the ``PPS_POSTED``
interrupt at least 1 ms (81,840 ticks) before the edge. The correction is
the target time minus the edge tick, in picoseconds, rounded to the nearest
integer (half away from zero). The true pulse time is therefore the edge tick
plus ``CORR_PS``.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - tick count T, edge tick, start tick, transmit-epoch tick, t_ref
     - 48-bit unsigned ticks; differences are taken modulo 2^48 and read as signed
   * - target
     - 48-bit tick plus a 48-bit unsigned fraction of a tick
   * - bias, residual, pseudorange, transition offset, prediction c0
     - 64-bit two's complement, 32 integer and 32 fractional bits, in ticks (32.32)
   * - bias rate and drift
     - 64-bit two's complement with 48 fractional bits, per millisecond
   * - prediction c1
     - 32-bit two's complement, LSB 2^-48 tick per tick
   * - prediction c2
     - 32-bit two's complement, LSB 2^-80 tick per tick squared
   * - cable delay, user offset
     - 32-bit two's complement picoseconds
   * - correction
     - 16-bit two's complement picoseconds, read sign-extended
   * - time step D
     - 32-bit two's complement ticks
   * - carrier NCO word and aid
     - 32-bit, cycles per sample times 2^32 (IF 4.092 MHz is 0x4000_0000); the aid is two's complement
   * - code NCO word and aid
     - 32-bit, chips per sample times 2^32 (nominal 0x1000_0000); the aid is two's complement
   * - code phase
     - chip index 0 to 1022 and a 32-bit chip fraction
   * - carrier phase
     - 32-bit cycle count and 32-bit phase fraction
   * - correlator sums
     - 18-bit two's complement
   * - DAC word
     - 20-bit unsigned
   * - C/N0
     - 16-bit unsigned, 0.1 dB-Hz

The measured transmit time of a channel is its transmit-epoch tick plus 80
times the chip index plus 80 times the chip fraction divided by 2^32 ticks.
It is exact in the 32.32 format, because one chip-fraction LSB is 80 x 2^-32
tick.

Register map
------------

All registers are 32 bits wide and word aligned. Unused bits read as zero
and ignore writes. Access: RW read and write, RO read only, W1C write one to
clear, WO write only, SH a shadow register (RW) whose active copy is taken at
each pulse edge.

Shadow registers
~~~~~~~~~~~~~~~~

``PERIOD``, ``CABLE_PS``, ``USER_PS``, ``WIDTH``, ``STEP``, ``STEP_CTRL``,
``MODE``, ``KP``, ``KI``, ``FILTER``, ``PRESET_LO``, ``PRESET_HI`` and
``PRESET_CTRL`` are shadow registers. Each unit that uses one copies it to its
own active copy in the clock of a pulse edge (``edge_stb``). A write that
completes in that same clock is not copied and belongs to the following edge.
Before the first edge after reset, the active copies hold the reset values,
except that a ``CTRL.RUN`` write that starts the schedule also copies every
shadow register: ``PERIOD``, ``CABLE_PS``, ``USER_PS`` and ``WIDTH`` in the time
base (Time base and PPS), and ``MODE``, ``KP``, ``KI``, ``FILTER`` and an armed
preset in the disciplining loop and the time solution, which see it as an edge. ``STEP_CTRL.ARM`` and ``PRESET_CTRL.ARM`` are
one-shot. The hardware clears ``STEP_CTRL.ARM`` in the edge clock that applies
the step (``tstep_stb``) and ``PRESET_CTRL.ARM`` in the edge clock that takes
the preset (``preset_evt``). A write of either register that completes in
that clock wins over the clear, because it belongs to the following edge. The
``STEP`` interrupt reports the step.

A shadow register reads back the value written. The units treat a few values
specially, as the register tables state (``WIDTH`` 0 acts as 1,
``MODE.STEER`` 3 acts as 2, ``SPI_CFG.DIV`` 0 acts as 1), and the register
still reads the written value.

Global
~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D57_0100
     - block identifier
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``RUN``: writing 1 starts the epoch schedule at ``START`` (reads 1 while running, as ``STATUS`` bit 0); writing 0 does nothing
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x0003_E800
     - bit 0 running, bit 1 holdover, bit 2 DAC high limit, bit 3 DAC low limit, bit 4 FIFO not empty (``FIFO_LEVEL`` nonzero), bit 5 SPI busy (a word pending, or a frame or the gap after it in progress), bits 17:8 ``ACTIVE_PERIOD`` in ms
   * - 0x000C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - event bits, table below
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per status bit
   * - 0x0018
     - ``TICK_LO``
     - RO
     - 0
     - T bits 31:0 in the setup clock of the read; captures ``TICK_HI``
   * - 0x001C
     - ``TICK_HI``
     - RO
     - 0
     - snapshot of T bits 47:32

Interrupt status bits:

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``CADENCE``
     - a sample arrived other than five clocks after the previous one
   * - 1
     - ``PPS_POSTED``
     - an edge and its correction were posted
   * - 2
     - ``PPS_CLAMP``
     - a PPS offset was clamped to a quarter period
   * - 3
     - ``PPS_LATE``
     - a target could not be posted 1 ms before its edge tick, or was dropped because the disciplining result came too late (no pulse for that boundary)
   * - 4
     - ``EPOCH``
     - an epoch was solved and its results are readable
   * - 5
     - ``HOLDOVER``
     - the loop entered holdover on its own
   * - 6
     - ``DAC_SAT``
     - the DAC word was clamped at a limit
   * - 7
     - ``FIFO_DROP``
     - a record was dropped because the dump FIFO was full
   * - 8
     - ``FIFO_AVAIL``
     - the dump FIFO level reached ``FIFO_THRESH``
   * - 9
     - ``START_ERR``
     - a channel start was rejected because its start tick was in the past or less than 64 ticks ahead
   * - 10
     - ``DEADLINE``
     - a channel reached its load epoch without a loop update
   * - 11
     - ``LOCK_LOST``
     - a channel lost phase lock
   * - 12
     - ``OVERRUN``
     - a channel dumped while its previous dump was still pending
   * - 13
     - ``ACQ_DONE``
     - an acquisition search ended, with or without a detection, or was aborted
   * - 14
     - ``STEP``
     - a time step was applied
   * - 15
     - ``HANDOVER_DROP``
     - an acquisition handover dropped because the host started, disabled or rewrote the code of its channel during the search, or started the channel while the handover waited (the channel's ``CH_STATUS`` bit 11 is set as well)
   * - 16
     - ``RUN_ERR``
     - ``CTRL.RUN`` was written with ``START`` not at least 1 ms in the future; the schedule did not start

Time base and PPS
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0100
     - ``PERIOD``
     - SH
     - 1000
     - bits 9:0 pulse period in ms, 10 to 1000; a write whose whole 32-bit value is outside the range is refused with ``pslverr``
   * - 0x0104
     - ``CABLE_PS``
     - SH
     - 0
     - cable delay, signed ps
   * - 0x0108
     - ``USER_PS``
     - SH
     - 0
     - user offset, signed ps
   * - 0x010C
     - ``WIDTH``
     - SH
     - 8184
     - bits 23:0 pulse width in ticks, at least 1 (0 acts as 1)
   * - 0x0110
     - ``STEP``
     - SH
     - 0
     - time step D, signed ticks
   * - 0x0114
     - ``STEP_CTRL``
     - SH
     - 0
     - bit 0 ``ARM``: apply ``STEP`` at the next edge
   * - 0x0118
     - ``START_LO``
     - RW
     - 0
     - tick of the first boundary T(0), bits 31:0
   * - 0x011C
     - ``START_HI``
     - RW
     - 0
     - bits 15:0: T(0) bits 47:32
   * - 0x0120
     - ``CORR_PS``
     - RO
     - 0
     - correction captured by the last ``EDGE_LO`` read, signed ps, sign-extended
   * - 0x0124
     - ``EDGE_LO``
     - RO
     - 0
     - posted edge tick bits 31:0; captures ``EDGE_HI`` and ``CORR_PS``
   * - 0x0128
     - ``EDGE_HI``
     - RO
     - 0
     - snapshot of the posted edge tick bits 47:32
   * - 0x012C
     - ``PPS_COUNT``
     - RO
     - 0
     - pulses issued since reset
   * - 0x0130
     - ``EPOCH_COUNT``
     - RO
     - 0
     - epoch strobes since reset, no-sample epochs included
   * - 0x0134
     - ``TB_STATUS``
     - RO
     - 0x0000_03E8
     - bits 9:0 active period in ms, bit 16 offset clamped at the last target (set with ``PPS_CLAMP``, cleared when a later target is formed without a clamp), bit 17 the last epoch strobe was a no-sample epoch

Disciplining loop
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0200
     - ``MODE``
     - SH
     - 0
     - bits 1:0 ``STEER`` (0 steering, 1 holdover, 2 measure-only, 3 acts as 2 and reads 3), bit 4 ``SINGLE`` (single-satellite), bits 11:8 ``SINGLE_CH``
   * - 0x0204
     - ``KP``
     - SH
     - 0
     - proportional gain, format in the Disciplining loop chapter
   * - 0x0208
     - ``KI``
     - SH
     - 0
     - integral gain, format in the Disciplining loop chapter
   * - 0x020C
     - ``FILTER``
     - SH
     - 0
     - bits 4:0 ``AVG_SHIFT`` (b_avg), bits 12:8 ``RATE_SHIFT`` (bias rate), bits 20:16 ``DRIFT_SHIFT`` (drift)
   * - 0x0210
     - ``PRESET_LO``
     - SH
     - 0
     - integrator preset bits 31:0 (32.32 DAC LSBs)
   * - 0x0214
     - ``PRESET_HI``
     - SH
     - 0
     - integrator preset bits 63:32
   * - 0x0218
     - ``PRESET_CTRL``
     - SH
     - 0
     - bit 0 ``ARM``: load the preset at the next edge
   * - 0x021C
     - ``DAC_CENTER``
     - RW
     - 0x80000
     - bits 19:0
   * - 0x0220
     - ``DAC_MIN``
     - RW
     - 0x00000
     - bits 19:0
   * - 0x0224
     - ``DAC_MAX``
     - RW
     - 0xFFFFF
     - bits 19:0
   * - 0x0228
     - ``AID_GAIN``
     - RW
     - 0
     - carrier NCO word per DAC LSB, signed, 16 fractional bits
   * - 0x022C
     - ``AID_REF``
     - RW
     - 0x80000
     - bits 19:0, DAC word of zero aid
   * - 0x0230
     - ``HOLD_N``
     - RW
     - 10
     - bits 15:0, epochs without a usable measurement before holdover; 0 disables
   * - 0x0234
     - ``SPI_CFG``
     - RW
     - 0x102
     - bits 7:0 ``DIV`` (clocks per SCLK half period), bits 11:8 ``CMD``
   * - 0x0238
     - ``DAC_WORD``
     - RO
     - 0
     - last word sent to the DAC
   * - 0x023C
     - ``DISC_STATUS``
     - RO
     - 0
     - bit 0 holdover, bit 1 high limit, bit 2 low limit, bit 3 automatic holdover (holdover while the ``MODE.STEER`` copied at the last edge is steering), bit 4 measure-only (the ``MODE.STEER`` copied at the last edge is 2 or 3)
   * - 0x0240, 0x0244
     - ``INTEG_LO``, ``INTEG_HI``
     - RO
     - 0
     - integrator I, 32.32 DAC LSBs
   * - 0x0248, 0x024C
     - ``DRIFT_LO``, ``DRIFT_HI``
     - RO
     - 0
     - drift, DAC LSBs per ms, 48 fractional bits
   * - 0x0250, 0x0254
     - ``BAVG_LO``, ``BAVG_HI``
     - RO
     - 0
     - filtered bias b_avg, 32.32 ticks. It changes at the end of an epoch processing, and a time step shows in it from the clock after ``tstep_stb``, the first clock in which ``IRQ_STATUS.STEP`` is seen
   * - 0x0258, 0x025C
     - ``RATE_LO``, ``RATE_HI``
     - RO
     - 0
     - bias rate used for the pulses (``disc_rate``), r or 0 while in holdover, ticks per ms, 48 fractional bits
   * - 0x0260
     - ``CARR_AID``
     - RO
     - 0
     - carrier aid word in force
   * - 0x0264
     - ``CODE_AID``
     - RO
     - 0
     - code aid quotient in force

Time solution
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0300
     - ``MEDIAN_THRESH``
     - RW
     - 0
     - rejection threshold, unsigned ticks with 16 fractional bits; 0 disables the test
   * - 0x0304
     - ``SLEW_LIMIT``
     - RW
     - 0
     - transition-offset slew per epoch, unsigned ticks with 16 fractional bits
   * - 0x0308, 0x030C
     - ``RAW_BIAS_LO``, ``RAW_BIAS_HI``
     - RO
     - 0
     - raw bias of the last epoch, 32.32
   * - 0x0310, 0x0314
     - ``BIAS_LO``, ``BIAS_HI``
     - RO
     - 0
     - output bias, 32.32
   * - 0x0318, 0x031C
     - ``TOFFS_LO``, ``TOFFS_HI``
     - RO
     - 0
     - transition offset, 32.32
   * - 0x0320
     - ``SOL_STATUS``
     - RO
     - 0
     - bits 11:0 channels used, bits 19:16 count used, bit 24 valid
   * - 0x0324, 0x0328
     - ``SOL_TICK_LO``, ``SOL_TICK_HI``
     - RO
     - 0
     - tick of the last epoch sample
   * - 0x032C
     - ``SOL_COUNT``
     - RO
     - 0
     - epochs solved (``sol_done``) since reset, wrapping

Loop engine
~~~~~~~~~~~

Formats and recommended values are in the Loop engine chapter. All reset to
zero, so software must program them before it starts a channel.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Description
   * - 0x0400
     - ``PLL_K1``
     - RW
     - PLL proportional gain, bits 15:0 mantissa and bits 20:16 shift
   * - 0x0404
     - ``PLL_K2``
     - RW
     - PLL first integrator gain, bits 15:0 mantissa and bits 20:16 shift
   * - 0x0408
     - ``PLL_K3``
     - RW
     - PLL second integrator gain, bits 15:0 mantissa and bits 20:16 shift
   * - 0x040C
     - ``FLL_K1``
     - RW
     - FLL proportional gain, bits 15:0 mantissa and bits 20:16 shift
   * - 0x0410
     - ``FLL_K2``
     - RW
     - FLL integrator gain, bits 15:0 mantissa and bits 20:16 shift
   * - 0x0414
     - ``DLL_K``
     - RW
     - DLL gain, bits 15:0 mantissa and bits 20:16 shift
   * - 0x0418
     - ``LOCK_CFG``
     - RW
     - lock detector settings, bits 27:0
   * - 0x041C
     - ``CN0_CFG``
     - RW
     - C/N0 estimator settings, bits 2:0 ``WIN`` and bits 15:8 ``BS_N``
   * - 0x0420
     - ``NAV_RAW``
     - RW
     - bits 11:0, one per channel: raw 1 ms records instead of navigation-bit records

Acquisition
~~~~~~~~~~~

The engine and its results are described in the Acquisition chapter. An
``ACQ_CMD.START`` write that is accepted copies ``ACQ_CFG``, ``ACQ_IF``,
``ACQ_DOPP``, ``ACQ_RATIO`` and ``ACQ_DWELL`` in its completing clock, so a
write to them during a search applies to the next search. The accepted start
clears ``ACQ_STATUS`` and the search results (``ACQ_PEAK`` to ``ACQ_CAPT_HI``
and ``ACQ_CLOCKS``) to zero. The ``ACQ_HO_*`` registers hold the last handover
record, issued or dropped, until the next one is formed. A handover is dropped
instead of issued when, after the accepted start, the host starts the target
channel, clears its ``CH_CTRL.ENABLE`` or writes its code region. The search
then ends with ``ACQ_STATUS`` bit 6 set, bit 4 low, ``HANDOVER_DROP`` and the
channel's ``CH_STATUS`` bit 11. A start while a search is running, or with
``ACQ_CFG.CH`` above 11, is refused. It changes nothing except the sticky
``ACQ_STATUS`` bit 5, which the next accepted start clears. ``ACQ_CMD.ABORT``
during a search stops it in the completing clock. The engine is idle from the
next clock, which carries the ``ACQ_DONE`` event with the aborted bit set, and
no handover is issued. An abort while the engine is idle does nothing, and a
write with both bits set is an abort.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0500
     - ``ACQ_CMD``
     - WO
     -
     - bit 0 ``START`` a search, bit 1 ``ABORT`` the search; issued in the clock where the write completes
   * - 0x0504
     - ``ACQ_CFG``
     - RW
     - 0x1430
     - bits 3:0 ``CH`` target channel, bits 6:4 ``SCALE`` quantizer shift, bits 10:8 ``ATTEMPTS`` (0 acts as 1), bit 12 ``HANDOVER`` start the channel on a detection
   * - 0x0508
     - ``ACQ_IF``
     - RW
     - 0x4000_0000
     - front-end carrier NCO word, without aid
   * - 0x050C
     - ``ACQ_DOPP``
     - RW
     - 0
     - centre Doppler of the search, signed carrier NCO word units
   * - 0x0510
     - ``ACQ_RATIO``
     - RW
     - 0x0100
     - bits 15:0 peak-to-second-peak ratio, unsigned with 8 fractional bits
   * - 0x0514
     - ``ACQ_DWELL``
     - RW
     - 0x03AB
     - bits 15:0 dwell threshold over the noise floor, unsigned with 8 fractional bits
   * - 0x0518
     - ``ACQ_STATUS``
     - RO
     - 0
     - bit 0 busy, bit 1 done, bit 2 detected, bit 3 aborted, bit 4 handover issued, bit 5 start refused (sticky), bit 6 handover dropped, bits 10:8 attempts begun, bits 13:12 state (0 idle, 1 capture, 2 search, 3 dwell)
   * - 0x051C
     - ``ACQ_PEAK``
     - RO
     - 0
     - bits 24:0 peak P of the last main search
   * - 0x0520
     - ``ACQ_SECOND``
     - RO
     - 0
     - bits 24:0 second peak Q of the last main search
   * - 0x0524
     - ``ACQ_CELL``
     - RO
     - 0
     - bits 10:0 half-chip phase of P, bits 20:16 bin of P
   * - 0x0528, 0x052C
     - ``ACQ_NOISE_LO``, ``ACQ_NOISE_HI``
     - RO
     - 0
     - 48-bit noise sum of the last main search; ``ACQ_NOISE_LO`` captures ``ACQ_NOISE_HI``
   * - 0x0530
     - ``ACQ_DWELL_PEAK``
     - RO
     - 0
     - bits 24:0 largest cell V of the last dwell
   * - 0x0534
     - ``ACQ_DWELL_CELL``
     - RO
     - 0
     - bits 10:0 half-chip phase of V, bits 21:16 bin of V (two's complement, -1 to ``BINS``)
   * - 0x0538, 0x053C
     - ``ACQ_CAPT_LO``, ``ACQ_CAPT_HI``
     - RO
     - 0
     - tick of the first sample of the last capture; ``ACQ_CAPT_LO`` captures ``ACQ_CAPT_HI``
   * - 0x0540
     - ``ACQ_HO_CARR``
     - RO
     - 0
     - carrier word of the last handover record, aid excluded
   * - 0x0544
     - ``ACQ_HO_CODE``
     - RO
     - 0
     - code word of the last handover record, aid excluded
   * - 0x0548
     - ``ACQ_HO_CHIP``
     - RO
     - 0
     - bits 9:0 chip index of the last handover record
   * - 0x054C
     - ``ACQ_HO_FRAC``
     - RO
     - 0
     - chip fraction of the last handover record
   * - 0x0550, 0x0554
     - ``ACQ_HO_START_LO``, ``ACQ_HO_START_HI``
     - RO
     - 0
     - start tick of the last handover record; the low word captures the high word
   * - 0x0558, 0x055C
     - ``ACQ_HO_TX_LO``, ``ACQ_HO_TX_HI``
     - RO
     - 0
     - transmit-epoch tick of the last handover record; the low word captures the high word
   * - 0x0560
     - ``ACQ_CLOCKS``
     - RO
     - 0
     - clocks from the accepted start to the end of the last search

Dump FIFO
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0600
     - ``FIFO_DATA``
     - RO
     - 0
     - reading pops the oldest word in the setup clock of the read; an empty FIFO reads 0 and pops nothing
   * - 0x0604
     - ``FIFO_LEVEL``
     - RO
     - 0
     - bits 8:0 words held
   * - 0x0608
     - ``FIFO_DROPS``
     - RO
     - 0
     - records dropped since reset, saturating
   * - 0x060C
     - ``FIFO_THRESH``
     - RW
     - 1
     - bits 8:0 level that sets ``FIFO_AVAIL``

Per-channel windows
~~~~~~~~~~~~~~~~~~~

Channel c (0 to 11) has a window at 0x1000 + 0x100 c. Offsets:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CH_CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``
   * - 0x04
     - ``CH_CMD``
     - WO
     - 
     - bit 0 ``START`` from the init record, bit 1 ``COMMIT`` the prediction staging set, bit 2 ``TXCORR`` apply ``TXCORR``, bits 7:4 ``GEN`` the generation a ``TXCORR`` command is meant for; the commands of one write are issued together, in the clock where the write completes
   * - 0x08
     - ``INIT_CARR``
     - RW
     - 0
     - carrier word, aid excluded
   * - 0x0C
     - ``INIT_CODE``
     - RW
     - 0
     - code word, aid excluded
   * - 0x10
     - ``INIT_CHIP``
     - RW
     - 0
     - bits 9:0 chip index, 0 to 1022
   * - 0x14
     - ``INIT_FRAC``
     - RW
     - 0
     - chip fraction
   * - 0x18, 0x1C
     - ``INIT_TX_LO``, ``INIT_TX_HI``
     - RW
     - 0
     - transmit-epoch tick of the code period in progress at the start
   * - 0x20, 0x24
     - ``INIT_START_LO``, ``INIT_START_HI``
     - RW
     - 0
     - start tick
   * - 0x28
     - ``CH_STATUS``
     - RO
     - 0
     - bit 0 running, bit 1 phase lock and bit 2 FLL active (see Channel loop status), bit 3 bit sync, bits 7:4 generation, bit 8 start rejected, bit 9 deadline missed, bit 10 dump overrun, bit 11 handover dropped, bit 12 prediction committed, bit 13 correction refused, bit 14 lagged (read live, see Samples); bits 11:8 and 13 are sticky and clear in the clock where a ``CH_CMD.START`` write completes, and an event in that clock leaves its bit set
   * - 0x2C
     - ``CH_CN0``
     - RO
     - 0
     - C/N0 in 0.1 dB-Hz
   * - 0x30, 0x34
     - ``PRED_C0_LO``, ``PRED_C0_HI``
     - RW
     - 0
     - staging c0, 32.32 ticks
   * - 0x38
     - ``PRED_C1``
     - RW
     - 0
     - staging c1
   * - 0x3C
     - ``PRED_C2``
     - RW
     - 0
     - staging c2
   * - 0x40, 0x44
     - ``PRED_TREF_LO``, ``PRED_TREF_HI``
     - RW
     - 0
     - staging t_ref tick
   * - 0x48
     - ``WEIGHT``
     - RW
     - 1
     - bits 15:0 solution weight; 0 excludes the channel
   * - 0x4C, 0x50
     - ``RESID_LO``, ``RESID_HI``
     - RO
     - 0
     - residual at the last epoch, 32.32; ``RESID_LO`` captures ``RESID_HI``
   * - 0x54
     - ``RESID_STATUS``
     - RO
     - 0
     - bit 0 used, bit 1 measured, bit 2 rejected by the median test
   * - 0x58
     - ``TXCORR``
     - RW
     - 0
     - signed ticks added to the channel's transmit-epoch tick by ``CH_CMD.TXCORR`` (see Transmit-epoch correction)

Channel loop status
~~~~~~~~~~~~~~~~~~~

``CH_STATUS`` bits 1 and 2 show the carrier loop mode of the channel's loop
state (Loop engine, section Phase-lock detector):

.. list-table::
   :header-rows: 1

   * - Mode
     - Bit 2 FLL active
     - Bit 1 phase lock
   * - wide FLL
     - 1
     - 0
   * - narrow FLL
     - 1
     - 0
   * - PLL trial
     - 0
     - 0
   * - locked
     - 0
     - 1

Both bits are clear during a PLL trial, which lasts at most ``N_LOCK`` dumps
while the channel is tracked, because the trial runs the PLL alone and has not
declared lock. A running channel (bit 0) with bits 1 and 2 clear is in a
trial, or its first dump has not been served yet. A failed trial returns the
channel to the narrow mode and sets bit 2 again, and a narrow or trial channel
whose frequency reading stays beyond a quarter cycle for eight dumps returns
to the wide mode. Neither raises ``LOCK_LOST``. ``LOCK_LOST`` is raised when a
running channel leaves the locked mode, by the lock detector or by the same
frequency rule. A restart or an enable clear of a locked channel clears bit 1
without the event.

Bits 1, 2 and 3 and ``CH_CN0`` read 0 from the clock in which bits 7:4 first
show a new generation until the loop engine has committed the update of the
first dump of that generation, however many starts and enable clears went by,
and from reset until the channel's first update is committed. Bits 1 to 3 of a
read therefore always belong to the generation in bits 7:4 of the same read.
The new generation shows from the third clock after the clock where a
``CH_CMD.START`` write completes (when the start is accepted) and from the
second clock after the clock where a ``CH_CTRL`` write that clears ``ENABLE``
completes. A start or an enable clear also drops a dump of the channel that is
pending, and one in service at the loop engine whose commit has not come by
the clock in which the new generation shows, so no loop state or update of the
earlier generation survives it. A service that committed before that clock
still places its record, tagged with the earlier generation, in the dump FIFO
in the clocks after the commit, and may raise ``LOCK_LOST`` in its commit
clock. A channel so restarted is measured by the time solution only once it
has declared phase lock again.

Code RAM window
~~~~~~~~~~~~~~~

Addresses 0x4000 to 0x45FC hold the 384 code words, word w of channel c at
0x4000 + 4 (32 c + w). Bit i of word w is chip 32 w + i. Word 31 holds chips
992 to 1022 in bits 30:0, and its bit 31 is written as zero and reads as
zero. Writes take no wait state. Reads of a written word wait for the
arbiter. A word not written since reset reads as zero without a wait state
and without a RAM access, because the register block keeps one written flag
per word.

The prediction
~~~~~~~~~~~~~~

The host's prediction for a channel is the pseudorange expected with a
perfect receiver clock, with every correction included, as a quadratic in the
receiver tick: rho(T) = c0 + c1 dt + c2 dt^2 with dt = T - t_ref (modulo 2^48,
read as signed, and at most 2^31 ticks in magnitude). The residual at an epoch
is the pseudorange minus rho at the epoch sample's tick, so a receiver clock
that is late gives a positive residual and bias. ``COMMIT`` copies the staging
set to the active set at the first epoch strobe that comes two clocks or more
after the clock where the write completes. A ``START`` in the same write has
then advanced the generation, so the set belongs to the new start. The copy is
tagged with the channel's generation, and the set is used only while the tag
equals the generation (``CH_STATUS`` bit 12). The time solution also retires
the set when the generation wraps from 15 to 0, so a set committed 16 starts
and enable clears earlier never applies again.

Transmit-epoch correction
~~~~~~~~~~~~~~~~~~~~~~~~~

A ``CH_CMD`` write with ``TXCORR`` passes the ``TXCORR`` register and the
write's ``GEN`` field to the tracking bank in the clock where the write
completes. When ``GEN`` equals the channel's generation in that clock, the
channel adds the signed value to its transmit-epoch tick at the first code
epoch of a sample whose ``smp_valid`` clock is that clock or a later one. A
sample that ends a code period therefore takes the correction when the write
completes in its ``smp_valid`` clock, which is the clock after the sample at
the port, or earlier. A later command that comes before that code epoch replaces the
value. An accepted start or an enable clear discards a correction not yet
applied.
When ``GEN`` differs, the command is refused: the channel is unchanged and
``CH_STATUS`` bit 13 is set. The host reads the generation from ``CH_STATUS``
bits 7:4 when it computes the correction, so a correction computed for the
satellite tracked before a restart is refused. The field is 4 bits wide, so a
correction must not be held across 16 starts and enable clears of its channel.

Inter-unit signals
------------------

Every strobe below is high for one clock. A value that goes with a strobe
holds until the next strobe of the same kind unless stated otherwise.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Rule
   * - ``smp_valid``, ``smp_data``
     - time base, tracking bank and acquisition
     - ``s_sample_valid`` and ``s_sample_data`` delayed by one clock; ignored in reset
   * - ``tick``
     - time base, all
     - T in the current clock; the tick of a sample is ``tick`` in its ``smp_valid`` clock
   * - ``epoch_stb``
     - time base, tracking bank
     - with ``smp_valid`` of the first sample whose tick is at or after the boundary T(k), or, when no sample has come by then, in the clock whose tick is T(k) + 8,184 (a no-sample epoch)
   * - ``epoch_empty``
     - time base, tracking bank
     - high with ``epoch_stb`` of a no-sample epoch; the bank latches no channel at it, gives ``latch_done`` and ``meas_tick`` as usual and shows every channel's ``s_meas_valid`` low, so the time solution finds no usable measurement in that epoch
   * - ``latch_done``, ``meas_tick``
     - tracking bank, time solution
     - at most four clocks after ``epoch_stb``; every channel's latch and the epoch sample's tick are then readable
   * - ``s_meas_sel`` and the ``s_meas_*`` values
     - time solution reads the tracking bank
     - registered mux, values of the channel selected in the previous clock
   * - ``dump_pending``
     - tracking bank, loop engine
     - bit c set at channel c's dump, cleared by ``s_dump_ack`` with ``s_dump_sel`` = c and by a start or an enable clear of c
   * - ``s_dump_sel``, ``s_dump_*`` values
     - loop engine reads the tracking bank
     - registered mux, values of the channel selected in the previous clock; stable while pending
   * - ``s_upd_*``
     - loop engine, tracking bank
     - written to channel ``s_upd_ch``'s pending words only if ``s_upd_gen`` is its current generation
   * - ``ch_gen``
     - tracking bank, all
     - 4-bit generation per channel, advanced at every start and every enable clear; it wraps from 15 to 0
   * - ``ch_lagged``
     - tracking bank, registers
     - one bit per channel, high from the clock after the sample that marks the channel lagged (see Samples) until the generation advances; read live as ``CH_STATUS`` bit 14
   * - ``aid_valid`` and the aid words
     - disciplining loop, tracking bank and acquisition
     - in the clock of ``spi_frame_done``; the words apply from the first sample after that clock
   * - ``spi_frame_start``, ``spi_frame_word``
     - DAC SPI master, disciplining loop
     - a frame begins with this word
   * - ``spi_frame_done``
     - DAC SPI master, disciplining loop
     - the clock in which ``m_spi_cs_n`` rises at the end of a frame
   * - ``sol_done`` and the ``sol_*`` values
     - time solution, disciplining loop and registers
     - once per epoch strobe, valid or not, after ``latch_done``
   * - ``disc_done``, ``disc_bias``, ``disc_rate``, ``holdover``
     - disciplining loop, time base and time solution
     - once per ``sol_done``, after the loop has used the epoch
   * - ``m_target_*``
     - time base, PPS
     - the next edge's target
   * - ``edge_stb``
     - PPS, all
     - the clock whose T is the edge tick (the first clock with ``pps`` high)
   * - ``shadow_stb``
     - registers, disciplining loop and time solution (at their ``edge_stb`` inputs)
     - ``edge_stb``, or the clock of a ``CTRL.RUN`` write while the schedule is not running, so the shadow registers written before the start apply from epoch 0
   * - ``tstep_stb``, ``tstep_ticks``
     - time base, all
     - in the ``edge_stb`` clock of an armed step; T in the next clock is T + 1 + D
   * - ``m_rec_*``
     - loop engine, dump FIFO
     - one word a clock; ``m_rec_first`` marks a record's first word
   * - ``s_start_*``
     - registers, tracking bank
     - a host start with its init record, in the clock where the ``CH_CMD`` write completes
   * - ``s_ho_*``
     - acquisition, tracking bank and registers
     - a handover start, one clock of ``s_ho_valid`` with its record; the words hold until the next record and are read as ``ACQ_HO_*``
   * - ``ho_drop_evt``
     - tracking bank, registers
     - one bit per channel, three clocks after the dropped handover or after the host start that replaced a waiting handover; sets ``HANDOVER_DROP`` and the channel's ``CH_STATUS`` bit 11
   * - ``acq_ho_drop_evt``
     - acquisition, registers
     - the target channel's bit, in the clock of ``acq_done_evt`` of a search whose handover was dropped for a touched target; merged with the tracking bank's ``ho_drop_evt`` by OR
   * - ``ch_enable``, ``s_start_valid``, ``s_start_ch``, ``s_code_wr``, ``s_code_addr``
     - registers, tracking bank and acquisition
     - acquisition watches them to mark its target channel touched
   * - ``s_acq_*`` (``m_code_*`` of acquisition)
     - acquisition reads the tracking bank's code RAM
     - as the host code read port: one request outstanding at a time, answered by ``s_acq_rvalid`` for one clock at most 15 clocks later
   * - ``acq_start``, ``acq_abort``
     - registers, acquisition
     - in the clock where the ``ACQ_CMD`` write completes
   * - ``cfg_acq_*``
     - registers, acquisition
     - ``ACQ_CFG``, ``ACQ_IF``, ``ACQ_DOPP``, ``ACQ_RATIO`` and ``ACQ_DWELL``, copied by the engine at an accepted start
   * - ``acq_done_evt`` and the acquisition status and results
     - acquisition, registers
     - ``acq_done_evt`` at the end of every search, including an abort; status and results read as they stand
   * - ``s_txc_*``
     - registers, tracking bank
     - a transmit-epoch correction with the generation of ``CH_CMD`` bits 7:4, in the clock where the ``CH_CMD`` write completes
   * - ``txc_refuse_evt``
     - tracking bank, registers
     - one bit per channel, in the clock after an ``s_txc_valid`` whose generation differs from the channel's; sets the channel's ``CH_STATUS`` bit 13
   * - ``run_req``
     - registers, time base
     - in the clock where a write of ``CTRL.RUN`` = 1 completes
   * - ``shd_*``, ``cfg_*``
     - registers, all
     - register values, new from the clock after the completing clock of the write
   * - ``s_pred_wr``, ``s_pred_commit`` and their values
     - registers, time solution
     - in the clock where the prediction write or the ``CH_CMD`` write completes
   * - ``s_pred_rd_*``, ``s_pred_rdata``, ``res_rd_ch``, ``res_rd_*``
     - registers read the time solution
     - combinational, sampled in the setup clock of the read
   * - ``s_code_wr``, ``s_code_rd``, ``s_code_rvalid``
     - registers, tracking bank
     - a write in its completing clock; a read request in the setup clock of the read, answered by ``s_code_rvalid`` for one clock at most 15 clocks later
   * - ``s_pop``
     - registers, dump FIFO
     - in the setup clock of a ``FIFO_DATA`` read while the FIFO is not empty

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Loop words and aid change at the same sample
     - both apply to that sample
   * - Epoch latch and a code epoch or word load at the same sample
     - the latch sees the state before the sample
   * - Host start and acquisition handover to one channel in one clock, or a handover while a host start is waiting for its start tick
     - the host wins; the handover is dropped with ``HANDOVER_DROP`` and the channel's handover-dropped status bit
   * - ``CH_CMD.START`` completing in the clock after ``s_ho_valid`` or later, while the handover waits for its start tick
     - the host record replaces the handover, which is dropped with ``HANDOVER_DROP`` and the channel's handover-dropped status bit
   * - ``CH_CMD.START``, ``CH_CTRL.ENABLE`` low or a code write on the target channel during a search, up to the clock before ``s_ho_valid``
     - the handover is not issued; ``HANDOVER_DROP``, the channel's handover-dropped status bit and ``ACQ_STATUS`` bit 6
   * - ``CH_CTRL.ENABLE`` cleared in the clock of ``s_ho_valid`` or the two after it
     - the tracking bank ignores the handover without an event
   * - ``START`` and ``ABORT`` in one ``ACQ_CMD`` write
     - an abort; the start is not taken
   * - ``ACQ_CMD.START`` while a search is running
     - refused; the search goes on and ``ACQ_STATUS`` bit 5 is set
   * - ``ACQ_CFG``, ``ACQ_IF``, ``ACQ_DOPP``, ``ACQ_RATIO`` or ``ACQ_DWELL`` written during a search
     - the write applies to the next search
   * - Host write and pulse edge in one clock
     - the write belongs to the following edge
   * - Prediction commit in the clock of an epoch strobe or in the clock before it
     - the commit belongs to the following epoch
   * - Host code write and channel read of the same word
     - order free: the channel gets the old or the new word
   * - FIFO push and pop in one clock
     - both happen, also when the FIFO is full
   * - Record start with fewer than 8 free words and no pop
     - the whole record is dropped and counted
   * - New DAC word while a frame is in flight
     - held as pending, the latest wins; the aid follows the frame actually sent
   * - Event and a W1C write of its status bit in one clock
     - the bit stays set
   * - Two channels dump in the same clock
     - both are pending; the loop engine serves them in round-robin order
   * - ``CH_CMD.START`` while the previous start is still waiting
     - the new record replaces the waiting one
   * - ``CH_CTRL.ENABLE`` cleared in the clock of a start
     - the channel stops; the start is dropped
   * - Start or enable clear of a channel while its dump is pending, being acknowledged, being served by the loop engine, or in the clock of a new dump
     - the dump is dropped with no loop update, record or ``LOCK_LOST``, unless the loop engine committed it before the new generation showed, in which case only its record and ``LOCK_LOST`` of the earlier generation remain; a dump in the clock where the start is accepted or the enable is cleared raises no ``OVERRUN``
   * - ``START`` and ``TXCORR`` in one ``CH_CMD`` write
     - the correction is checked and taken as by a ``TXCORR`` alone, and a ``GEN`` other than the channel's generation sets ``CH_STATUS`` bit 13 in the clock after the start clears the sticky bits. An accepted start discards the correction two clocks after the write unless a code epoch of the running channel in the clock of the write or the next one has taken it. After a refused start (``START_ERR``) the running channel applies it at its next code epoch
   * - ``START`` and ``COMMIT`` in one ``CH_CMD`` write
     - both happen; the set is copied at an epoch strobe two clocks or more after the write, when the new generation shows, so it belongs to the new start
   * - ``CH_CMD.TXCORR`` completing in the ``smp_valid`` clock of a sample that ends the channel's code period
     - the correction applies at that code epoch; one completing in the clock after it waits for the next code epoch

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Sample not five clocks after the previous one
     - ``CADENCE`` set, except at the first sample after reset or ``CTRL.RUN``
   * - Sample in the clock right after a sample that the tracking bank used
     - the tracking bank ignores the sample, and an epoch strobed with it has no valid latch; every running or waiting channel is marked lagged (``CH_STATUS`` bit 14, see Samples)
   * - Sample used by the tracking bank not five clocks after the previous one it used, other than the first after reset
     - sample used; every running or waiting channel is marked lagged (``CH_STATUS`` bit 14, see Samples)
   * - Start sample of a channel five clocks or more after its start tick
     - the channel starts and is marked lagged (``CH_STATUS`` bit 14, see Samples)
   * - ``CH_CMD.TXCORR`` with a ``GEN`` other than the channel's generation
     - command refused, ``CH_STATUS`` bit 13
   * - Loop update misses its load epoch
     - words kept for one more period, ``DEADLINE`` and channel status
   * - Channel start tick in the past, or less than 64 ticks ahead
     - no start, ``START_ERR`` and channel status
   * - Channel loses lock
     - excluded from the solution, ``LOCK_LOST`` and channel status
   * - No usable measurement for ``HOLD_N`` epochs while steering
     - holdover, ``HOLDOVER``
   * - DAC word clamped
     - anti-windup, ``DAC_SAT`` and status
   * - PPS offset outside a quarter period
     - clamped, ``PPS_CLAMP``
   * - Samples stop
     - epochs go on from T as no-sample epochs without usable measurements, so pulses continue and holdover follows after ``HOLD_N`` of them; when the samples return, the first used sample marks every running or waiting channel lagged
   * - Disciplining result too late for its edge
     - target dropped, no pulse for that boundary, ``PPS_LATE``; the next pulse follows at the next boundary
   * - Target closer than 1 ms to its edge when formed
     - posted anyway if the edge is still ahead, ``PPS_LATE``
   * - Acquisition search whose last attempt fails the peak test or the dwell
     - search ends without a handover, ``ACQ_DONE`` with ``ACQ_STATUS`` detected low
   * - Sample not five clocks after the previous one, after the first sample of an acquisition attempt's main capture up to its handover sample
     - the attempt fails at its next decision, the handover sample included, so it hands nothing over (Acquisition chapter, Sample cadence)
   * - ``ACQ_CMD.START`` while busy, or with ``ACQ_CFG.CH`` above 11
     - start refused, sticky ``ACQ_STATUS`` bit 5, no ``ACQ_DONE``
   * - Dump FIFO full at a record start
     - record dropped and counted, ``FIFO_DROP``
   * - Dump while the previous dump is pending
     - the new dump replaces it, ``OVERRUN``
   * - APB unmapped address, read-only write, write-only read, ``PERIOD`` out of range
     - ``pslverr``, nothing changes
   * - ``CTRL.RUN`` with ``START`` less than 1 ms ahead
     - schedule not started, ``RUN_ERR``
