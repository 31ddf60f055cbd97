==============================
Bolero-DEMOD Design Review
==============================

1 Method
========

The plan was reviewed twice before design work by reviewers who had no part in
it and read only the requirements and the plan. They worked concrete cases
through it and report only faults they could show with a failing case. Each
row below gives the case, its severity, the fix now in the architecture, and
the test or run that covers it. A row whose test does not exist yet says so.

2 First Review
==============

The first review also recomputed the FFT cycle table (50.8 % to 59.4 % engine
load at four channels and 12 MS/s), the bank mapping, a transform SQNR of
about 68 dB for 16-bit block floating point, and the memory arithmetic, and
found them consistent.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - 32K at lock on a 0 dB SFN channel. A P1 is detected but S1/S2 fails, the
       held first window is never released, every later job queues behind it
       and the ring overruns.
     - high
     - Frame timing is a flywheel at lock. A P1 that fails to decode or is
       missed releases the held window with the current configuration at gate
       close and counts as a miss. Only a decoded FEF P1 cancels windows.
     - ``gi_win``, ``gi_win_p1`` (unit); no top-level test with a corrupted or absent P1 yet
   * - R2
     - PP7 to PP4 at a frame start with the non-causal filter. Symbols of the
       old frame still in the data delay are classified with the new pattern.
     - high
     - Two active configuration banks. Every job carries its bank index, every
       unit reads the bank its symbol names, and a bank is freed when its last
       frame has left ``bol_cell``.
     - ``csr_regs``, ``formal_csr_banks``, ``t2_pp_change_1k``, ``t2_fc_change_1k`` (the last fails, see the known issues)
   * - R3
     - Offset of 20.5 P1 spacings at 0 dB. Part A is transformed with its
       fractional offset, every P1 carrier splits over two bins and half the
       decisions are one spacing off.
     - high
     - The P1 job loads part A through a rotator that removes the measured
       fractional offset.
     - ``p1_awgn`` (fractional parts near plus or minus 0.5 and the range edges)
   * - R4
     - Locked at +50 spacings, the signal is lost and returns at -40. The
       derotator keeps the old correction and part A appears at -90, outside
       the search.
     - high
     - Loss of lock restarts from step 1, which returns the derotator, Farrow
       and loop integrators to nominal. Measured offsets are added to nominal.
     - ``ctl_sequence`` (unit); no top-level signal-loss test yet
   * - R5
     - A CW tone at signal power on an unused P1 carrier outweighs the carrier
       pattern in the integer search.
     - high
     - Each bin's power is limited to a programmable multiple of the mean bin
       power before the integer search and S1/S2.
     - ``p1_cw_dc``, ``p1_cw_used``, ``p1_cw_unused`` (unit)
   * - R6
     - One channel at 32K and one at 1K. A 32K job runs 102,000 cycles without
       preemption, so the 1K symbols finish several symbol times late.
     - high
     - A small bank set serves jobs of 4K or less between passes of a large
       job. Earliest-deadline-first scheduling with a deadline one symbol
       after the window closes.
     - ``fft_sched_4x32k``, ``fft_sched_32k_3x1k``, ``fft_sched_32k_3x1k``, ``fft_sched_mixed`` (unit)
   * - R7
     - 2K, a 20-sample pre-echo appears. CIRs of three symbols windowed
       before the move each request the same shift, and the window moves 80
       samples.
     - high
     - Window requests are absolute, computed from the tagged window offset of
       the CIR's own symbol, and ``bol_gi`` sets the offset rather than adding.
     - ``gi_win`` (offset set, not added), ``trk_win_1k``, ``trk_win_32k`` (unit); no top-level pre-echo test yet
   * - R8
     - 50 ppm at 32K turns the edge carriers by 5 rad between symbols. The
       symbol-differential CPE comes out pi off and the sampling loop runs
       away.
     - high
     - The sampling offset comes from the phase difference of CP products a
       bounded number of carriers apart, and the CPE is summed after that
       slope is removed.
     - ``trk_est_32k_50ppm``, ``trk_est_32k_m50ppm`` (unit); the top-level 50 ppm target is not run yet
   * - R9
     - 32K, Dy = 4, a frame without a closing symbol. The last three data
       symbols never get later pilots, never start, and the ring overruns every
       frame. P2 pilots have nowhere to go.
     - high
     - At the frame end the waiting symbols are released with the closing
       symbol's estimate, or their latest observation. A third pilot bank
       holds P2 and closing pilots.
     - ``chest_pattern_dx3_dy4_fc``, ``chest_pattern_dx6_dy2_nofc`` (unit, consecutive frames with and without a closing symbol)
   * - R10
     - Three data-delay slots, as the requirements state, deadlock at Dy = 4.
     - medium
     - Four slots, three waiting and one being written (a deviation from the
       requirements' three-symbol delay, stated in the architecture).
     - ``chest_full_rate`` (unit)
   * - R11
     - At 1K, a 32K job of another channel delays CIR job m past the unload of
       symbol m + 5, which overwrites pilot history that CIR m needs.
     - medium
     - Folded into the general rule of R12: a data job starts only when its
       unload overwrites nothing that a waiting symbol or CIR job needs.
     - ``chest_stall_dy2`` covers the general rule; no test of a CIR job delayed behind another channel's 32K job yet

3 Second Review
===============

The second review found the cases below in the plan. Each was settled in the
specification before the units were built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12
     - Non-causal mode, Dy = 2, the demapper stalls as symbol s starts its
       equalization. Later unloads overwrite the observations of s - 1 that
       s still needs, and wrong cells leave unflagged. The same holds for the
       causal filter, the third bank and the CIR interlock.
     - high
     - ``bol_chest`` raises ``dat_room`` only when the next unload overwrites
       no observation or estimate that a waiting symbol or CIR job needs,
       derived from Dy, the filter mode and the third bank.
     - ``chest_stall_dy2`` (unit)
   * - R13
     - Dy = 4, a held port overruns the ring and job m + 4 is dropped. The
       waiting symbols need observations that only m + 8 would bring, which can
       never be unloaded, so the channel deadlocks.
     - high
     - On a dropped job or a restart the waiting symbols are first released as
       at a frame end, holding their latest observations. The history restarts
       after they have left.
     - ``chest_drop``, ``chest_restart`` (unit)
   * - R14
     - Firmware writes a new pilot pattern, the frame start comes before its
       next write, and a half-written configuration is loaded.
     - high
     - A commit register. The pending copy loads as one set only once
       committed, and writes to it while a commit is outstanding are refused
       with ``pslverr``.
     - ``csr_regs``, ``formal_csr_banks`` (unit)
   * - R15
     - A missed P1 before a FEF demodulates the FEF as a T2 frame, and the
       flywheel then rejects the true T2 P1.
     - high
     - The frame configuration holds the FEF length and interval, and the
       flywheel schedules T2 frames and FEF parts. A missed P1 cancels windows
       in a FEF slot and releases them in a T2 slot.
     - ``gi_win`` (missed P1 in a T2 slot and in a FEF slot, unit)
   * - R16
     - NCH = 4, one channel at 32K, three at 1K. The three 1K windows close as
       the 32K unload of 27,841 cycles starts, and the last 1K job misses its
       deadline.
     - high
     - A job of 4K or less also interrupts a larger job's load and unload at
       1,024-word boundaries. The worst case is recomputed in the architecture
       (about 21,400 cycles against 34,400).
     - ``fft_sched_32k_3x1k``, ``fft_sched_mixed`` (unit)
   * - R17
     - The error table restarted from step 2, which keeps the old derotator
       setting, so a signal returning 50 kHz away is acquired 100 kHz off.
     - high
     - Loss of lock restarts from step 1 everywhere in the specification, and
       P1 events seen before step 1 has settled are discarded.
     - ``ctl_sequence`` (unit)

4 Findings in the RTL
=====================

The RTL was read against the specification by a reviewer who had not written
it, and the scheduler was model-checked. The faults found, all fixed, are
listed below with the test that now covers each.

.. list-table::
   :header-rows: 1
   :widths: 6 40 34 20

   * - Id
     - Failing case
     - Fix
     - Covered by
   * - F1
     - At lock every on-time P1 was reported as a miss, because the gate closed
       before the P1 decision (about 6,650 samples after the P1 start) arrived.
     - The gate deadline covers the worst decision latency (10,240 samples),
       and the held window uses the P1 position.
     - ``gi_win_p1``
   * - F2
     - The full configuration loaded at once in the middle of a frame, and lock
       rose with no frame start.
     - ``ctl_acq`` is low while the channel waits for L1, so the load and lock
       follow a frame start.
     - ``ctl_sequence``
   * - F3
     - The resampler stream forked to two consumers that each took a held beat
       on their own ready, so one sample could be taken several times.
     - Each consumer sees the beat as valid only while the other is ready.
     - ``make lint``, ``make elab``; no directed test yet
   * - F4
     - The scheduler offered a slot a stale entry, so a large job could be
       launched into the small memory set after a flush and a new request.
     - Offers are checked against their entry in every cycle.
     - ``formal_fft_sched_slot_class``, ``formal_fft_sched_wait``
   * - F5
     - Real Wiener coefficients were applied to a channel placed ``CTL_WADV``
       samples into the window, which limited data MER on a clean channel.
     - Pilot columns are turned to centre the channel before the
       interpolation and the estimate is turned back.
     - ``chest_centre``, ``chest_centre_dx3``
   * - F6
     - Impulse responses of acquisition data symbols moved the window by more
       than a thousand samples before lock.
     - No impulse response is taken from data symbols of an acquisition
       configuration.
     - ``t2_awgn_1k``

5 Review of the ADC Loop and Budget Change
==========================================

The change to ``bol_adc`` that brought long AGC blocks with a dead band, geared
DC and IQ loops, the exact FIFO drop count and the fixed-point budget was
reviewed from the requirements and the changed specification alone. The
widths, the Gray crossing and the loop figures were recomputed and found
consistent. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A1
     - t2_mer_noiseless_1k reaches 34.26 dB (data) and 27.70 dB (P2) against
       the 40 dB requirement, and the floor costs 0.49 dB and 1.87 dB at
       25 dB SNR against 0.2 dB allowed. The stage sum of 59.0 dB was listed
       beside the target as if it were a check.
     - high
     - The account presents the stage rows as a sum of unit figures, states
       the miss and its parts, and lists it as a known issue. The floor
       itself is not fixed, because the repair lies after the transform.
     - ``t2_mer_noiseless_1k`` (fails, known issue); no test at 32K and no
       25 dB echo test against the float receiver yet
   * - A2
     - The damaged centre pilot is spread by the Wiener interpolation, so
       data carriers 8 to 25 from the centre reach about 33 dB, and a repair
       of the centre carrier alone would leave them damaged.
     - medium
     - The affected span is stated as the centre carrier plus the Wiener
       span, and the repair must act on the centre pilot before the
       interpolation. Not built.
     - none yet; the per-carrier figure is derived from
       ``t2_mer_noiseless_1k``
   * - A3
     - Every acquisition restarted the DC and IQ gear, so at 32K the centre
       carrier stayed within 20 dB of its own power for 175 ms, beyond the
       first P2 and data.
     - medium
     - ``ctl_restart`` keeps the DC and IQ estimates and gear, fast AGC only
       pauses the gear, and a reset or a cleared enable starts them again.
       The time after which P2 and data are trusted is stated, and
       Architecture section 7 step 1 is corrected.
     - ``adc_gear``; no top-level restart test at lock yet
   * - A4
     - At ``CTL_AGC_SLOW`` 4 a +0.9 dB drift could give a step of zero words
       if the dead band and the shift were read after an integer shift, and
       the true-dB band was given as 0.125 dB.
     - medium
     - The error is a signed value in 1/256 word, the dead band is compared
       before the shift, the shifted error is rounded symmetrically into an
       accumulator with eight fraction bits, and the band is stated as
       -0.091 to +0.177 dB for the default target.
     - ``adc_agc_track``
   * - A5
     - A 60 ms loss of signal at lock wound the gain word up to 1023, and
       the return at the old level clipped for tens of milliseconds.
     - medium
     - A long block more than 6 dB low holds the word for up to 64 blocks,
       and one more than 6 dB high re-enters fast blocks for 32 blocks.
     - ``adc_dropout``; no top-level dropout test for loss of lock yet
   * - A6
     - A FEF part moved the AGC to the FEF level, or a block mixing FEF and
       T2 samples stepped the word inside the next T2 frame.
     - medium
     - ``ctl_fe_freeze`` holds the AGC, DC and IQ loops and their gear,
       and drops the running AGC block on both edges.
     - ``adc_fef``
   * - A7
     - The phase loop sees ``2^-5`` of its coefficient error, so its time
       constant was twice that of the gain loop and its hold only two time
       constants long.
     - low
     - The phase loop integrates twice the cross product.
     - ``adc_gear``, ``adc_loops``
   * - A8
     - The IQ gear time read 0.7 s against 0.35 s computed, the estimator
       figure read -65.8 to -69.6 dB against -65.4 to -69.0 dB, and the AGC
       swing was given two ways.
     - low
     - Each figure is corrected once from its test.
     - document check, no test
   * - A9
     - The exact drop count named the wrong section and left out the counter
       saturation, the clear in the cycle of an event, the status count
       limit and a reset window usable by a checker.
     - low
     - The window is stated in core rising edges, the registers each reset
       clears are listed, and the three limits are given in the interface.
     - ``adc_fifo`` (ADC reset swept 0 to 10 core cycles after a drop)
   * - A10
     - The 40 MHz phase never gave more than two drops per core cycle, and a
       stall at a core clock slower than the ADC saturates the pending count.
     - low
     - The saturation outcomes are stated, and a phase with 15 drops between
       two edges of a 2.4 MHz core clock was added. A long stall at a core
       clock slower than the ADC is outside the specification.
     - ``adc_fifo`` (wrap phase); no test of pending saturation, because the
       bound checker asserts that it never occurs
   * - A11
     - The outcomes where ``ctl_restart``, ``ctl_agc_fast``,
       ``ctl_fe_freeze``, ``C_AGC`` and ``C_FELOOP`` meet, and the effect of
       one ADC reset on the core-side counts, were not stated.
     - low
     - A precedence table is added to the unit document and a reset table to
       the interface.
     - ``adc_agc_prec``, ``adc_gear``, ``adc_fifo``; the ``C_AGC`` and
       ``C_FELOOP`` shift writes have no test yet
