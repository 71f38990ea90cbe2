Design overview
===============

Moonwort is the baseband of a GPS L1 C/A timing receiver with its own
oscillator disciplining loop. Two-bit samples from the RF front end feed twelve
tracking channels. One time-shared loop engine closes every channel's carrier
and code loops once per 1 ms dump. At each pulse-period boundary the tracking
bank latches every channel's code and carrier state, the time solution turns
those measurements and the host's range predictions into one receiver-clock
bias, the disciplining loop steers the oscillator through a 20-bit DAC, and the
PPS generator places the next pulse on a tick and posts its sub-tick correction
in picoseconds. Every word on that path is fixed point with a stated width, so
the pulse time can be traced to the bit.

.. code-block:: text

                 s_sample_*                                    APB3, irq
                     |                                            |
                +----v-----+   samples, tick   +-------------+  +--v------+
                | timebase |------------------>| track bank  |<-| regs    |
                |          |   epoch strobe    | 12 channels |  |         |
                +--+----^--+                   | code RAM    |  +--^---^--+
          target   |    | bias, rate           +--+-----^----+     |   |
                +--v--+ |                 dumps   |     | words    |   |
         pps <--| pps | |                   +-----v-----+----+     |   |
                +-----+ |                   |  loop engine   |--> dump FIFO
                        |                   +----------------+
                +-------+------+  bias   +---------------+ latched
                |  discipline  |<--------| time solution |<-- measurements
                +-------+------+         +---------------+
                        | DAC word, aid words to the bank
                  +-----v-----+
                  |  DAC SPI  |--> m_spi_*
                  +-----------+

Clocking and cadence
--------------------

The block runs on one clock at 81.84 MHz, synthesized from the disciplined
oscillator. That is 80 clocks a chip and five clocks a sample. Chip, sample and
tick times are therefore commensurate integers, and picoseconds appear only in
the cable delay, user offset and correction registers. The five clocks after a
sample form its frame, in which every channel advances once and the wide loop
arithmetic is split into 32-bit limbs on successive clocks.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``mw_gpsdo_top``
     - wiring only
   * - ``mw_timebase`` and its three parts
     - sample framing and cadence check, 48-bit tick counter, epoch schedule, active timing registers, PPS target
   * - ``mw_pps``
     - edge on the nearest tick, correction in ps, posting, pin
   * - ``mw_acq``
     - capture of 4 ms of decimated samples, 128-correlator search over 2,046 half-chip phases and 21 Doppler bins, peak test, verification dwell, handover to a channel
   * - ``mw_track_bank``, ``mw_track_channel``
     - twelve channels with carrier and code NCOs, E/P/L correlators and 1 ms dumps, code RAM and its arbiter, epoch latch
   * - ``mw_loop_engine``
     - FLL-assisted third-order PLL, carrier-aided DLL, lock and C/N0 detectors, bit sync, navigation records
   * - ``mw_time_solution``
     - pseudoranges, residuals against the host's prediction, median test, weighted bias, set-change continuity
   * - ``mw_discipline``
     - PI steering, drift and holdover, bumpless gain switching, anti-windup, DAC word and steering aid
   * - ``mw_dac_spi``
     - SPI master for the DAC
   * - ``mw_dump_fifo``
     - record FIFO to the host
   * - ``mw_regs``
     - APB3 registers, acquisition registers, per-channel windows, code RAM window, interrupts
   * - ``mw_ram_1p``, ``mw_ram_2p``
     - RAM wrappers; arrays over 4,096 bits map to IHP SG13G2 SRAM macros

Steering without Doppler steps
------------------------------

A steering step changes the sample clock, and with it the apparent Doppler of
every satellite. The disciplining loop therefore sends two global aid words, one
for the carrier NCOs and one for the code NCOs, that every channel adds to its
own increment. The aid changes at the first sample after the SPI frame that
changes the DAC, and the loop engine's own words exclude it, so a steering step
is invisible to the tracking loops up to the accuracy of the host's oscillator
gain. The code aid is the carrier aid divided by 1540, and its remainder is
carried from sample to sample, so its mean rate is exact.

Epoch chain
-----------

The time base schedules a boundary every pulse period and strobes an epoch at
the first sample at or after it. The tracking bank latches each channel's state
before that sample's advance. The time solution forms each channel's
pseudorange and residual, rejects outliers, and forms the weighted bias, kept
continuous across changes of the satellite set. The disciplining loop updates
its integrator and DAC word, and the time base forms the next pulse's target
from the bias, the bias rate, the cable delay and the user offset. The PPS unit
places the edge on the nearest tick and posts the correction at least 1 ms
ahead. Once posted, an edge is never moved, so there is exactly one pulse per
period.

Verification
------------

One transaction-level reference model in Python, written from these chapters,
steps every dump, epoch and pulse. Testbenches capture a unit's state when a
transaction starts, step the model, and assert equality when the transaction
completes, following the end-to-end method of A Formal-Based Approach for
Efficient RISC-V Processor Verification (section 3). SymbiYosys proofs cover the
properties that simulation misses most easily, each with its depth stated and
each also written as a concurrent assertion in the unit's bound checker.
