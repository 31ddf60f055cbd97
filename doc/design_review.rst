==============================
Bolero-DEMOD Design Review
==============================

1 Method
========

The plan and each later change were reviewed by reviewers who had no part in
them and read only the requirements and the specification. A finding is
reported only with a case that fails. Each table gives the case, its
severity, the fix or the reason for none, and the test or run that covers it.
The reasoning behind a fix is kept in the unit specification or the
architecture, and a row marked as a known issue is also listed in the known
issues. Ids are unique within a section, and W1 to W9 of section 5 are
distinct from W1 to W19 of section 11.

2 First Review
==============

The first review of the plan also recomputed the FFT cycle table (50.8 % to
59.4 % engine load at four channels and 12 MS/s), the bank mapping, a
transform SQNR of about 68 dB for 16-bit block floating point and the memory
arithmetic, and found them consistent. Its findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - 32K lock on a 0 dB SFN channel. A P1 fails S1/S2, the held window is
       never released and the ring overruns.
     - high
     - Flywheel at lock, a failed or missed P1 releases the held window at
       gate close (architecture section 4.2).
     - ``gi_win``, ``gi_win_p1``, ``p1_undecodable_1k``, ``fef_miss_1k``
   * - R2
     - A pilot pattern change at a frame start classifies old symbols in the
       data delay with the new pattern.
     - high
     - Two active configuration banks. Every job carries its bank index, every
       unit reads the bank its symbol names, and a bank is freed when its last
       frame has left ``bol_cell``.
     - ``csr_regs``, ``formal_csr_banks``, ``t2_pp_change_1k``; ``t2_fc_change_1k``
       (full suite)
   * - R3
     - A P1 offset of 20.5 spacings splits every carrier over two bins.
     - high
     - The P1 job loads part A through a rotator that removes the measured
       fractional offset.
     - ``p1_awgn`` (fractional parts near plus or minus 0.5 and the range edges);
       ``p1_edge_hi_plus_1k`` (top level); ``p1_edge_hi_minus_1k``,
       ``p1_edge_lo_plus_1k``, ``p1_edge_lo_minus_1k`` (top level, full suite)
   * - R4
     - Lock at +50 spacings, loss and return at -40. The kept derotator puts
       part A outside the search.
     - high
     - Loss of lock restarts from step 1, which returns the derotator, Farrow
       and loop integrators to nominal. Measured offsets are added to nominal.
     - ``ctl_sequence`` (unit); ``loss_return_hold_1k`` (locked at +50 spacings, the
       signal returns at -40.3, ports held for one frame); ``loss_return_1k``
       (the same without the hold) and ``loss_return_32k`` (full suite);
       ``loss_return_sro_1k`` (full suite, the sampling clock also moves from
       +50 to -50 ppm, which at 1K the sampling pull-in absorbs whether or not
       the integrators were restored)
   * - R5
     - A CW tone on an unused P1 carrier outweighs the carrier pattern.
     - high
     - Bin power limited to a multiple of the mean bin power.
     - ``p1_cw_dc``, ``p1_cw_used``, ``p1_cw_unused``
   * - R6
     - One channel at 32K and one at 1K. The 1K symbols finish late behind a
       32K job of 102,000 cycles.
     - high
     - Small bank set for jobs of 4K or less, earliest deadline first
       (architecture section 5.4).
     - ``fft_sched_4x32k``, ``fft_sched_32k_3x1k``, ``fft_sched_mixed``
   * - R7
     - Three CIRs windowed before a move each request the same shift, and the
       window moves three times as far.
     - high
     - Absolute window requests from the tagged offset of the CIR's own
       symbol.
     - ``gi_win``, ``trk_win_1k``, ``trk_win_32k``, ``sfn_pre_echo_1k``,
       ``sfn_pre_echo_32k`` (full suite)
   * - R8
     - 50 ppm at 32K turns edge carriers by 5 rad a symbol, and the CPE comes
       out pi off.
     - high
     - The sampling offset comes from the phase difference of CP products a
       bounded number of carriers apart, and the CPE is summed after that
       slope is removed.
     - ``trk_est_32k_50ppm``, ``trk_est_32k_m50ppm`` (unit); ``sync_50ppm_plus_1k``;
       ``sync_50ppm_minus_1k`` and at 32K ``sync_50ppm_plus_32k`` and
       ``sync_50ppm_minus_32k`` (full suite). Neither 32K test reaches the
       case, because the guard decision takes at most 24.8 ppm at 32K and no
       guard is found (known issue), so no top-level run covers it.
   * - R9
     - 32K, Dy 4, a frame without a closing symbol. The last data symbols
       never start and P2 pilots have no bank.
     - high
     - Waiting symbols released at the frame end, a third pilot bank for P2
       and closing pilots.
     - ``chest_pattern_dx3_dy4_fc``, ``chest_pattern_dx6_dy2_nofc``
   * - R10
     - Three data-delay slots deadlock at Dy 4.
     - medium
     - Four slots, a stated deviation from the requirements.
     - ``chest_full_rate``, ``t2_pp_change_1k``, ``hold_drop_1k``
   * - R11
     - At 1K a 32K job delays a CIR job until its pilot history is
       overwritten.
     - medium
     - Covered by the room rule of R12.
     - ``chest_stall_dy2``, ``chest_cir_late``, ``t2_chan4_mixed_32k`` (full
       suite, not run to its end)

3 Second Review
===============

The second review of the plan found the cases below, each settled in the
specification before the units were built.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R12
     - Dy 2, a stalled demapper. Later unloads overwrite observations that a
       waiting symbol still needs.
     - high
     - ``dat_room`` only when the next unload overwrites nothing still needed
       (channel estimator specification, section 3.6).
     - ``chest_stall_dy2``
   * - R13
     - Dy 4, a held port drops job m + 4 and the waiting symbols deadlock.
     - high
     - A drop or restart first releases the waiting symbols.
     - ``chest_drop``, ``chest_restart``, ``hold_drop_1k``
   * - R14
     - A frame start between two firmware writes loads a half-written
       configuration.
     - high
     - Commit register, writes refused while a commit is outstanding.
     - ``csr_regs``, ``formal_csr_banks``
   * - R15
     - A missed P1 before a FEF demodulates the FEF as T2.
     - high
     - The frame configuration holds the FEF length and interval, and the
       flywheel schedules T2 frames and FEF parts. A missed P1 cancels windows
       in a FEF slot and releases them in a T2 slot.
     - ``gi_win`` (missed P1 in a T2 slot and in a FEF slot, unit); ``fef_miss_1k``
       (a blanked FEF P1 and a blanked T2 P1 after a FEF); ``fef_1k`` (full suite)
   * - R16
     - NCH 4, one 32K and three 1K channels. The last 1K job misses its
       deadline behind the 32K unload of 27,841 cycles.
     - high
     - Small jobs also interrupt loads and unloads at 1,024-word boundaries.
     - ``fft_sched_32k_3x1k``, ``fft_sched_mixed``
   * - R17
     - A restart from step 2 keeps the old derotator, so a signal back 50 kHz
       away is acquired 100 kHz off.
     - high
     - Loss of lock restarts from step 1 everywhere in the specification, and
       P1 events seen before step 1 has settled are discarded.
     - ``ctl_sequence`` (unit); ``loss_return_hold_1k``; ``loss_return_1k``,
       ``loss_return_reset_1k``, ``loss_return_sro_1k`` (full suite)

4 Findings in the RTL
=====================

The RTL was read against the specification by a reviewer who had not written
it, and the scheduler was model-checked. These faults were fixed without a
severity grade.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - F1
     - Every on-time P1 at lock was reported as a miss, because its decision
       came about 6,650 samples after the P1 start, after the gate closed.
     - not graded
     - Gate deadline covers the worst decision latency.
     - ``gi_win_p1``
   * - F2
     - The full configuration loaded mid-frame and lock rose with no frame
       start.
     - not graded
     - Load and lock follow a frame start.
     - ``ctl_sequence``
   * - F3
     - A forked resampler stream could deliver one sample twice.
     - not graded
     - Each consumer sees the beat only while the other is ready.
     - ``make lint``, ``make elab``, no directed test
   * - F4
     - A stale scheduler offer could put a large job in the small memory set.
     - not graded
     - Offers checked against their entry every cycle.
     - ``formal_fft_sched_slot_class``, ``formal_fft_sched_wait``
   * - F5
     - Real Wiener coefficients on an uncentred channel limited data MER.
     - not graded
     - Pilot columns turned to the centre and back.
     - ``chest_centre``, ``chest_centre_dx3``
   * - F6
     - Acquisition CIRs moved the window before lock.
     - not graded
     - No CIR from acquisition data symbols.
     - ``t2_awgn_1k``

5 Review of the Table Window and Captures
=========================================

This review covered the post-FFT table window, the wider ``CFG_NP2`` and the
impulse-response and constellation captures.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - W1
     - 32K PP7 extended mode. Carrier flags are loaded before L1 and the
       locked frame uses the wrong CP and reserved-tone sets.
     - high
     - Fixed for the continual pilots. They moved to a sorted list per
       configuration bank (``TBL_CPL``), written while that bank is free and
       taking effect with its configuration at a frame start, 32,768 bits a
       copy at 32K against 131,072 for a second flag table (Architecture,
       section 8.3). The reserved tones stay in the unbanked flag table and
       are listed as a known issue.
     - ``t2_pp_change_1k``, ``t2_pp_change_8k`` (full suite), ``cell_t2``
       (two banks of different patterns), ``csr_regs``
   * - W2
     - A commit in IDLE or a restart in GI leaves no bank free, and WAIT_CFG
       hangs.
     - high
     - The non-current bank is freed once the channel is drained in
       acquisition.
     - ``csr_regs``, ``formal_csr_banks``
   * - W3
     - A held port keeps old symbols downstream, and a flag write lands between
       the two classifier reads of a carrier.
     - high
     - The window opens only when the channel is drained.
     - ``csr_regs``, no top-level test with a held port
   * - W4
     - Two definitions of the window for an outstanding commit and a write of
       0.
     - medium
     - One definition in the register specification, section 5.2.
     - ``csr_regs``
   * - W5
     - A second P1 of another size in WAIT_CFG leaves windows and ``JT_NOUT``
       disagreeing.
     - medium
     - S1 and S2 latched, another T2 size restarts (control unit
       specification, section 2).
     - ``ctl_sequence``, no top-level test
   * - W6
     - A window write to a Wiener bank in use was both allowed and refused.
     - low
     - Every bank may be written in the window.
     - ``csr_regs``
   * - W7
     - A ``G_CON_CTRL`` write next to the first beat fell between the stated
       rows.
     - low
     - A write in the beat's cycle or the next cancels the start.
     - ``csr_regs``
   * - W8
     - 256 captures between two status reads leave SEQ unchanged.
     - low
     - Status bit 4 (OVW).
     - ``csr_regs``
   * - W9
     - The CIR word-to-tap mapping held only for jobs from bin 0.
     - low
     - Word n is tap ``(JT_BIN0 + n) mod 2^JT_LOG2``.
     - ``csr_regs``

6 Review of the P1 Detector Change
==================================

This review covered the area trigger, the phasor-sum fraction and the
second-order S1/S2 products. Each case was checked against the RTL and the
float receiver before it was acted on.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - D1
     - After a clear the area sum subtracts unwritten history and holds the
       condition true.
     - high
     - Already correct in the RTL, now specified and checked against a shadow.
     - ``p1_reset_noise``, the checker in every P1 test
   * - D2
     - A late area trigger leaves the first part of a split peak out of ``F``.
     - medium
     - None, both remedies tried lost frames (P1 specification, section 2.3).
       Known issue.
     - none
   * - D3
     - A 0 dB echo at 1,024 samples biases ``F``, 59 of 100 frames found
       against 95.
     - high
     - None known inside the detector. Known issue.
     - ``p1_sfn_1024`` (fails, known issue)
   * - D4
     - Noise alone meets the area condition once in about 10 million samples.
     - medium
     - A group at 3/4 of the threshold is also required.
     - ``p1_noise``, ``p1_noise_model``, ``p1_noise_long`` (full suite)
   * - D5
     - The gate's decision budget assumed an early trigger.
     - medium
     - Latest trigger bounded, margin ``256 - D`` (guard-interval
       specification, section 4.3).
     - none
   * - D6
     - Plus or minus 64 spacings with a fraction near one half wraps outside
       the search.
     - medium
     - Search over -65 to 65.
     - ``p1_edge_pos``, ``p1_edge_neg``, ``p1_tie``
   * - D7
     - The area rule was stated three ways.
     - low
     - One rule from group maxima in the specification and the model.
     - float model lines of every P1 test, no bit-exact trigger comparison
   * - D8
     - The stretch boundaries of the second-order products were ambiguous.
     - low
     - The items of each product are listed.
     - found counts against the model, no gap-sum comparison
   * - D9
     - Port priority, scan start, phasor slot, sum timing and two widths were
       unstated.
     - low
     - All stated in the P1 specification.
     - ``a_hist_port`` and ``a_scan_word`` in every P1 test

7 Review of the Noise Factors
=============================

This review covered the per-bank noise factors carried in ``TBL_WIENER``
words and the definition of CSI.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - N1
     - A window load of Wiener banks was accepted by the register block and
       dropped by the estimator and the equalizer.
     - high
     - The in-use rule is applied by the register block alone (register
       specification, section 5.2).
     - ``eq_*``, ``chest_wiener``, no top-level window load
   * - N2
     - CP carriers are marked in P2 and closing symbols, so L1 cells count as
       noise samples.
     - high
     - Fixed. The classifier marks continual pilots in T2 data and DVB-T
       symbols only, and the table set takes that shape. P2 and closing
       symbols leave the noise variance unchanged, so the L1 cells of the
       acquisition frames have no estimate and read the nominal CSI 1.0
       with the invalid flag (section 12, R7).
       ``bol_trk`` runs its integer check and products on the P2 pilots of a
       P2 symbol.
     - ``cell_t2``, ``chest_*``, ``trk_cp_p2_1k``, ``trk_cp_p2_32k``,
       ``trk_est_p2_1k``, ``t2_awgn_1k``
   * - N3
     - CSI after a restart rests on one residual and spreads by several dB.
     - medium
     - Geared update gain, a -128 exponent marks no estimate.
     - ``eq_csi_wiener_8k``, ``eq_csi_wiener_8k_first``,
       ``eq_csi_wiener_1k``, ``eq_csi_wiener_b3_rand``, every ``eq_*`` test
   * - N4
     - Causal mode leaves CSI about 1.15 dB high.
     - medium
     - None, no causal factor is defined. Known issue.
     - none
   * - N5
     - Standard 8K pilot amplitudes leave CSI about 2.7 dB high.
     - medium
     - None, the factor is stored per bank. Known issue.
     - none
   * - N6
     - DVB-T continual pilots at one phase move CSI by about 0.5 dB.
     - medium
     - None. Known issue.
     - none
   * - N7
     - MISO CSI of an odd-column continual pilot lies near 0 dB.
     - medium
     - None, the factor is undefined (equalizer specification, section 8).
     - none
   * - N8
     - A factor read back sign-extended and written again becomes 0 or
       0xFFFF.
     - medium
     - Factors above 1.0 taken as 1.0, zero taken as written, no read-back.
     - ``eq_factor_clamp``, no read-and-restore test
   * - N9
     - First-frame P2 MER lies 3.2 to 3.5 dB below the float receiver.
     - high
     - None, needs a per-stage comparison (equalizer specification, section
       8). Known issue.
     - none
   * - N10
     - Mean CSI misses the mean per-cell SNR by up to 1.5 dB under an echo.
     - medium
     - Bias and meaning stated in the equalizer specification, section 8.
     - none
   * - N11
     - CSI saturates at 36.1 dB.
     - medium
     - None, a stated measurement limit. Known issue.
     - none
   * - N12
     - ``CFG_LDATA``, the DVB-T case and the modulo 8 of ``CFG_WBANK + 1``
       were unstated.
     - low
     - Written into the specifications.
     - none (documents only)
   * - N13
     - The factor's rounding error and its test were stated two ways.
     - low
     - Absolute 2^-16, one test name.
     - ``eq_csi_wiener_8k``
   * - N14
     - Symbols in flight at a restart can take a newly loaded bank's factor.
     - low
     - None. Known issue.
     - none
   * - U1
     - A Wiener write and a bank load in one access were judged in different
       cycles.
     - medium
     - Decided once by the register block.
     - ``eq_*``, ``chest_wiener``, no test of the meeting
   * - U2
     - A broadcast Wiener write was judged late by the equalizer.
     - medium
     - The equalizer takes its own channel's strobe only.
     - none
   * - U3
     - Core reset during a Wiener write could split factor and coefficient.
     - medium
     - Both written in one cycle.
     - none
   * - U4
     - A Wiener write on a stopped channel with symbols in flight.
     - low
     - Performed, stated in the register specification, section 6.
     - none

8 Review of the ADC Loop and Budget Change
==========================================

This review covered the long AGC blocks with a dead band, the geared DC and IQ
loops, the exact FIFO drop count and the fixed-point budget of ``bol_adc``.
The widths, the Gray crossing and the loop figures were recomputed and found
consistent.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A1
     - ``t2_mer_noiseless_1k`` reaches 34.26 dB (data) and 27.70 dB (P2)
       against 40 dB, and the floor costs 0.49 dB and 1.87 dB at 25 dB SNR
       against 0.2 dB.
     - high
     - None, the repair lies after the transform. Known issue.
     - ``t2_mer_noiseless_1k`` (fails, known issue), ``t2_mer_echo_1k``, no
       32K test
   * - A2
     - The damaged centre pilot spreads over the Wiener span.
     - medium
     - The repair acts on the centre pilot before interpolation, built in
       ``bol_chest`` (architecture section 6.4).
     - derived from ``t2_mer_noiseless_1k``
   * - A3
     - Every acquisition restarted the DC and IQ gear, 175 ms at 32K.
     - medium
     - ``ctl_restart`` keeps the estimates and gear.
     - ``adc_gear``, no top-level restart test at lock
   * - A4
     - A +0.9 dB drift at ``CTL_AGC_SLOW`` 4 could step zero words.
     - medium
     - Dead band before the shift, rounded accumulator.
     - ``adc_agc_track``
   * - A5
     - A 60 ms loss wound the gain word up to 1023 and the return clipped.
     - medium
     - Hold for 64 low blocks, fast blocks after a high one.
     - ``adc_dropout``, no top-level dropout test
   * - A6
     - A FEF part moved the AGC.
     - medium
     - ``ctl_fe_freeze`` holds the loops.
     - ``adc_fef``
   * - A7
     - The phase loop ran at half the gain loop's speed.
     - low
     - Twice the cross product integrated.
     - ``adc_gear``, ``adc_loops``
   * - A8
     - Three figures disagreed with their tests.
     - low
     - Each corrected from its test.
     - document check
   * - A9
     - The drop count's section, limits and reset window were incomplete.
     - low
     - The window is stated in core rising edges, the registers each reset
       clears are listed, and the three limits are given in the interface.
       The drop count is now kept across an ADC reset, so no window remains
       and a drop before an ADC reset is always counted.
     - ``adc_fifo`` (ADC reset swept 0 to 10 core cycles after a drop)
   * - A10
     - No phase gave more than two drops a core cycle.
     - low
     - A 15-drop phase added, pending saturation asserted never to occur.
     - ``adc_fifo``, no saturation test
   * - A11
     - Outcomes of meeting controls and of one ADC reset were unstated.
     - low
     - Precedence table (ADC specification, section 2.6) and reset table.
     - ``adc_agc_prec``, ``adc_gear``, ``adc_fifo``, no ``C_AGC`` or
       ``C_FELOOP`` shift test

9 Review of the Tracking, SFN Timing and Accuracy Change
========================================================

This review covered the skipped early windows, the sampling pull-in, the FEF
phase, the centre-carrier correction and a window placement on the first path.
The window placement and its pilot turn were withdrawn afterwards, because
they cost ``t2_mer_echo_1k`` 0.5 dB (P2) and 0.8 dB (data), and part A is now
decoded from the start of the detection region while the frame timing stays at
its centre. The rows give the state after that.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - S1
     - 1K, guard 128, 0 dB echo at 120 or 144 samples falls outside the P2
       bank and L1 is never decoded.
     - high
     - Partly fixed. ``CTL_WADV`` now gives the delay at which the window
       places the centre of the channel, and firmware sets it to ``N_G / 2``
       (architecture section 4.2). The acquisition P2 windows place the P1
       timing, which lies between the paths of a 0 dB pair, there, and the
       P2 bank is turned to the same point, so both paths of an echo inside
       the guard fall in the bank. The proposed centre ``CTL_WADV + N_G/2``
       was not taken, because with the P1 timing between the paths it would
       put the first path outside the bank. The P1 timing of one frame can
       lie 20 samples from that of another, so acquisition P2 symbols still
       have part of a path outside the guard at 120 samples.
     - ``echo_inside_guard_1k`` (locks, data within 0.2 dB, acquisition P2
       0.97 dB below the receiver, known issue); ``echo_past_guard_1k``
       (fails, known issue, full suite)
   * - S2
     - 1K, Dx 6, echo at 120 samples. The response spans 170.7 samples, the
       echo is read as a pre-echo and the window moves 50 samples early.
     - high
     - Midpoint rule over half a job either side (tracking specification,
       section 3.8).
     - ``trk_win_1k``, ``trk_win_8k_vl``, ``echo_inside_guard_1k``
   * - S3
     - ``CFG_FEFINT`` 3, lock without a FEF P1, next FEF P1 missed. The FEF
       part leaves as data.
     - high
     - Lock waits for a FEF P1 (control unit specification, section 5). See
       section 11, W1.
     - ``fef_miss_1k``, ``ctl_sequence``, ``fef_phase_unknown_1k`` (full
       suite)
   * - S4
     - 50 ppm needs over 2^31 steps on ``trk_tim``, one 1K carrier 1.05e11
       steps on ``trk_frq``, past a 32-bit port.
     - high
     - Documentation fault. The RTL carries both corrections on 48 bits,
       and the port tables of the tracking and resampler specifications now
       say so.
     - ``sync_50ppm_plus_1k`` and ``sync_50ppm_minus_1k`` (timing step -49.0
       and +46.5 ppm, the second in the full suite)
   * - S5
     - 32K echo at 4,112 samples detected as a second P1.
     - high
     - A P1 within ``N + N_G`` of the last is dropped (guard-interval
       specification, section 4.2).
     - ``gi_second_p1_in_gate``, ``echo_past_guard_32k`` (fails, known
       issue), both full suite
   * - S6
     - The centre-carrier estimate from unturned columns gives 0.52 of the
       channel.
     - medium
     - Turned columns, fixed Lagrange weights (architecture section 6.4).
     - ``chest_line_dx3_dy4``, ``chest_line_miso`` (full suite),
       ``t2_mer_noiseless_1k``
   * - S7
     - The guard margin had no tolerance and truncated toward the
       interference.
     - medium
     - Midpoint rule with equal margins (tracking specification, section
       3.8).
     - ``trk_win_1k``, ``echo_inside_guard_1k``
   * - S8
     - The collapse hold-off in core cycles is 2,418 samples at 1.845 MS/s.
     - medium
     - 16,384 samples counted on ``smp_take``.
     - ``ctl_sequence``, ``fef_acq_1m7_1k`` (full suite)
   * - S9
     - The delay centre came from the last window request.
     - medium
     - No longer applies, the turn was withdrawn.
     - none needed
   * - S10
     - A CW level of -6 dB was written in from a test result.
     - medium
     - The level was removed and ``cw_p1_band_1k`` is back at signal power.
       ``cw_p1_band_m6_1k`` at -6 dB stands beside it. No erasure of the
       carriers next to a tone is built.
     - ``cw_p1_band_1k`` (fails, known issue, full suite), ``cw_p1_band_m6_1k``
       (passes)
   * - S11
     - Accuracy budget figures contradicted their tables.
     - low
     - Each corrected from its test.
     - document check, ``t2_mer_noiseless_*``

10 Review of the MISO and DVB-T Change
======================================

This review covered MISO in the channel estimator and DVB-T acquisition (the
guard decision by anchored runs, the scattered-pilot phase and ``C_TALIGN``).
The band-edge rule, the tap geometry of the two classes, the Alamouti
formulas, the unpaired last cell, the widths of the halved difference and the
``C_TALIGN`` fields were recomputed and found consistent.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - V1
     - 1K, Dx 3, second transmitter at 92 samples. Zeroed odd columns copy
       every path half a job later, to tap 394, and the window runs early.
     - high
     - One CIR job per pilot class (architecture section 6.5).
     - ``chest_miso_*``, ``trk_win_miso_1k``, ``miso_late_tx2_1k`` (fails,
       window ends at -108 samples against -42, known issue), both full suite
   * - V2
     - Two transmitters at one delay in antiphase cancel in the even columns.
     - high
     - Delay spread and first path per class, over both classes.
     - ``chest_miso_*``, ``trk_win_miso_1k`` (full suite)
   * - V3
     - The run of twelve hits needs 13 symbol periods, so 32K misses three
       frames.
     - high
     - None, the run stays twelve. Known issue.
     - ``t2_awgn_8k``, ``sync_50ppm_plus_32k`` (full suite, not run)
   * - V4
     - A 0 dB echo near N/12 samples keeps the class votes from agreeing.
     - high
     - Each class sum divided by its value in the previous symbol.
     - ``gi_spphase_echo`` and its Verilator run
   * - V5
     - A ``C_TALIGN`` write during a pilot-phase correction leaves the frame
       two symbols off.
     - medium
     - Such a write is refused (status bit 13).
     - ``gi_align``
   * - V6
     - A second ``C_TALIGN`` moving backwards repeats symbol tags.
     - medium
     - A disagreeing write ends the frame.
     - ``gi_align``
   * - V7
     - At 2K a wrong guard of 19/128 scores a hit every period through the P1
       carry.
     - medium
     - A carry needs the channel's last P1 detection.
     - ``gi_metric_t2_echo_248_2k_seed1`` to ``seed8`` (seeds 6 and 8 fail,
       known issue), ``gi_metric_t2_p1_carry``, ``gi_metric_t2_p1_undetected``
   * - V8
     - A change between SISO and MISO restarted acquisition.
     - medium
     - Such a change with the same S2 is not a restart.
     - ``ctl_sequence``, ``miso_switch_1k``
   * - V9
     - A ``C_TALIGN`` request waiting at a restart was applied after it.
     - medium
     - A restart drops it and sets the refused bit.
     - ``gi_align``
   * - V10
     - The MISO tag of the unpaired last cell was undefined.
     - low
     - The tag follows the bank's ``CFG_MISO`` (interface section 3.2).
     - ``miso_l1_1k`` (fails for another reason, known issue)

11 Review of the Window, Centre-Carrier, Restart and FEF Change
===============================================================

This review covered the midpoint window rule, the centre-carrier correction,
the MISO impulse response per class, the generation drop at a restart, the
hold-off in samples, the wait for a FEF P1 and the equalizer's first-symbol
CSI and MER period.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - W1
     - ``CFG_FEFINT`` 3, first FEF P1 missed. Lock is declared with the
       flywheel out of step.
     - high
     - Fixed. ``bol_gi`` confirms the phase only when a gate takes a decoded
       FEF P1 (``gi_fef_ok``), and until then a gate that closes with no
       decision releases no window and waits for the next decoded T2 P1.
       ``bol_ctl`` locks only with ``gi_fef_ok`` high (guard-interval unit,
       section 4.6; control unit, section 5). This fix has not had its own
       review.
     - ``gi_win_fef``, ``ctl_acq_bounds``, ``ctl_sequence``,
       ``fef_phase_unknown_miss_1k`` (full suite)
   * - W2
     - The FEF wait can outlast ``CTL_TOUT_LOCK``, and a long FEF with its P1
       missed restarts the channel.
     - medium
     - Fixed. Each frame start refused for the phase restarts
       ``CTL_TOUT_LOCK``, and the wait has its own bound of ``2 CFG_FEFINT +
       3`` frame starts. In T2 acquisition a collapse is a loss only 16,384
       samples past a decoded T2 P1, or after 2^23 samples, and a gate that
       released no window clears the hold-off (control unit, sections 4 and
       5). This fix has not had its own review.
     - ``ctl_acq_bounds``, ``gi_win_fef``, ``fef_long_miss_1k`` (full suite)
       for the long FEF part at lock; ``fef_long_miss_acq_1k`` (full suite)
       for the long FEF part in acquisition, which passes since a P1 off the
       symbol grid re-anchors the acquisition frame (section 14); no
       top-level test of the wait against ``CTL_TOUT_LOCK``
   * - W3
     - The loss table gave the hold-off as 2^19 cycles.
     - medium
     - Corrected (control unit specification, section 4).
     - ``ctl_sequence``, ``fef_acq_1m7_1k`` (full suite)
   * - W4
     - 1K, a -6 dB echo at 115 samples read folded stays 79 samples past the
       guard.
     - high
     - None (tracking specification, section 3.8.1). Known issue.
     - none (``trk_win_wrap_1k``, ``echo_inside_guard_m6_1k`` proposed)
   * - W5
     - The firmware stand-in set ``C_WIN`` to a quarter of the guard.
     - high
     - Half the guard (verification plan, sections 2.6 and 6).
     - every T2 and DVB-T top-level test
   * - W6
     - The float receiver's window had two rules.
     - medium
     - The midpoint rule per frame.
     - ``t2_mer_echo_1k``, ``sfn_pre_echo_1k``
   * - W7
     - Architecture section 6.5 kept the old MISO window rule.
     - high
     - Midpoint rule at ``2 Dx`` and ``M2``.
     - ``trk_win_miso_1k``, ``miso_late_tx2_1k`` (fails, known issue), both
       full suite
   * - W8
     - The last path and centre tap of a MISO pair were undefined.
     - medium
     - ``bol_trk_win`` takes them over both jobs.
     - ``trk_win_miso_1k`` (full suite)
   * - W9
     - A path beyond ``N / (3 S)`` after the window advance biases the
       centre-carrier average.
     - high
     - None, ``CTL_CCEN`` must be low (channel estimator specification,
       section 3.12). Known issue.
     - none (``dvbt_echo_guard_2k`` proposed)
   * - W10
     - An old P2 symbol measured after a restart reloads the average.
     - medium
     - Only the current generation is measured.
     - ``chest_line_restart`` (full suite)
   * - W11
     - A carrier correction after the average started leaves it stale for
       18 frames at 32K.
     - medium
     - None, firmware clears by ``CTL_CCEN`` (channel estimator
       specification, section 3.12). Known issue.
     - none (``cfo_step_lock_32k`` proposed)
   * - W12
     - The average's gear gave no running mean.
     - low
     - The gear rises at ``2^g`` measurements.
     - ``chest_line_dx3_dy4``, ``chest_line_miso`` (full suite),
       ``chest_line_gear`` not written
   * - W13
     - Clearing ``CTL_CCEN`` leaves up to four corrected symbols.
     - low
     - Transient stated.
     - none (``chest_line_toggle`` not written)
   * - W14
     - Symbols held in WAIT_L1 count in the MER period.
     - medium
     - Fixed with section 12, R8 (equalizer specification, section 3.8).
     - none (``mer_carrier_fef_1k`` proposed)
   * - W15
     - 8K, the ring-back P2 symbols can be the first L1 cells.
     - medium
     - None, needs a change to ``bol_gi`` or ``bol_cell``. Known issue.
     - none (``t2_l1_backpressure_8k`` proposed)
   * - W16
     - The centre-carrier subtraction lengthens the unload input path.
     - medium
     - Registered bus, four-stage update.
     - ``chest_*``, ``make synth-unit UNIT=chest``
   * - W17
     - Four restarts within about 1,000 cycles, while 32K symbols drain for
       about 334,000, wrap the 2-bit generation.
     - low
     - Fixed by a restart that leaves RESTART only with the channel drained
       and steps the generation only after RESTART was left, so at most two
       generations exist (architecture, section 6.3). The drain time was
       corrected by the review of section 12 (R1).
     - ``ctl_gen_burst``, ``a_gen_not_live``
   * - W18
     - MISO with Dx 32 wraps the six-bit spacing to 0.
     - low
     - None, no T2 pattern has Dx above 24. Known issue.
     - none (``trk_win_miso_dx32`` proposed)
   * - W19
     - The known issues, the estimator specification (two rows for
       ``chest_switch_dy1``) and the fixed-point account contradicted the
       change.
     - low
     - Corrected.
     - document check

12 Review of the changes to restart, realignment, CSI, FEF phase and carrier lists
==================================================================================

One reviewer, given only the requirements and the changed specification,
worked cases through the drain that ends RESTART, the DVB-T realignment by
``C_TALIGN``, the binary16 CSI with its invalid flag, the marking of split
Alamouti pairs, the two MER accumulator sets, the causal noise factor, the
FEF phase and the acquisition checks, and the continual-pilot lists. Its
findings R1 to R13 are listed below, with R14 from a top-level test that
failed after these changes were merged. They are distinct from the R rows of
section 2.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - A restart at 32K lock drains three symbols of 27,841 carriers at one
       carrier every four cycles, about 334,000 cycles and not the 84,000
       given, so the 262,144-cycle bound of the control checker fires.
     - medium
     - Figure corrected (architecture, section 6.3). The checker bound is
       524,288 cycles, above the 445,456 of four released slots. The test
       feeds the cell mapper at one carrier every four cycles and adds a
       restart at 32K lock.
     - ``ctl_gen_burst`` (RESTART of 334,085 cycles), ``a_drain_bound``
   * - R2
     - T2 acquisition windows run on past the P2 symbols as data-type
       symbols of the acquisition bank, whose list firmware never writes and
       which is not reset. The CP products, FLL, timing integrator, pull-in
       and collapse then depend on RAM contents, and at 16K and 32K
       (``N_P2 = 1``) everything in acquisition rests on them.
     - high
     - Every list has a written bit, cleared by reset and set by a write of
       its entry 0, and an unwritten list reads as empty. A T2 data symbol
       of a bank with ``CFG_LDATA`` zero has no pilot set in any unit, so
       ``bol_trk`` takes no products and no CP result from it (architecture,
       sections 7, 8.3 and 11.9). A list common to every pilot pattern was
       not chosen, because the continual pilots of the project table set
       share no carrier between the eight patterns at any size. At 16K and
       32K the fractional step then has no symbol pair in acquisition. Known
       issue. No acquisition symbol then feeds the noise estimate, so every
       acquisition P2 cell is flagged CSI-invalid, and the firmware stand-in
       weights such L1 cells by 1 (architecture, section 7).
     - ``trk_cp_acq_data``, ``cell_t2``, ``cell_t2_cp_low``
   * - R3
     - At 32K the CP check on P2 pilots cannot reach its 9/8 margin at the
       0.42-carrier P1 fraction residual (expected ratio 1.057), so every
       sweep fails and the channel never locks.
     - high
     - The margin is 33/32 when a symbol of the sweep used P2 pilots and
       stays 9/8 on continual pilots (tracking specification, section 3.2).
     - ``trk_cp_p2_32k_res42``
   * - R4
     - ``CFG_FEFINT`` 1, a first P1 of a return decided while the ADC clips,
       487 samples late. The FEF P1 after its frame voided the timing check,
       the next T2 P1 restarted the frame unchecked, and the slip was never
       seen. A failed decode in the frame escaped the same way.
     - high
     - Fixed. The first decoded P1 of an acquisition frame is checked
       whether it is a T2 or a FEF P1, since a FEF part starts on the symbol
       grid of the frame before it. One failed decode allows the grid 2,048
       samples on as well, and only a second one voids the check
       (guard-interval unit, section 4.2).
     - ``gi_win_slip`` and its Verilator run; ``loss_return_1k`` (full
       suite) does not reach the check
   * - R5
     - With FEF parts the first data cell comes four frames after the first
       P1 in ``fef_1k`` and up to ``CFG_FEFINT + 3`` frames in general,
       because only a gate that takes a FEF P1 confirmed the phase.
     - high
     - Fixed for a configuration that loads at the first T2 frame after an
       acquisition FEF P1. The phase is confirmed when that T2 P1 lies
       ``CFG_FEFLEN`` after the FEF P1 within the guard and the gate of the
       first locked frame takes the next T2 P1 (guard-interval unit, section
       4.6). A later load still waits for a FEF P1 in a gate. Known issue.
     - ``gi_win_slip`` and its Verilator run; ``fef_1k`` (full suite) gives
       the first data cell in frame 4, three frames after the first P1,
       before and after the change (``make test TEST=fef_1k``), because its
       configuration loads at the second T2 frame after the acquisition FEF
       P1 and the gate of that frame is a FEF slot. No top-level test has
       the configuration load at the first T2 frame after a FEF part.
   * - R6
     - 16K and 32K, FEF P1 missed in TRACK. The 16,384-sample collapse
       hold-off expired before the first symbol with CP products, 41,344
       samples after the decode at 16K, and declared a loss on a signal that
       stayed.
     - medium
     - Fixed. The hold-off counts four symbols with valid CP products after
       the decoded T2 P1 (``trk_col_valid``), not samples (control unit,
       section 4).
     - ``ctl_acq_bounds``, ``ctl_sequence``; no top-level test at 16K or 32K
   * - R7
     - Cells with no noise estimate read CSI 0x0000, so with no continual
       pilots in P2 every L1 cell of an acquisition frame gets zero weight in
       a CSI-weighted decoder. Five texts disagreed.
     - medium
     - Such cells read the nominal 1.0 (0x3C00) with the invalid flag, in
       the RTL and in all texts (equalizer specification, sections 3.5 and
       3.7). Known issue for the equal weights.
     - every ``eq_*`` test, ``eq_restart_drain``, ``csi_awgn_1k``
   * - R8
     - The MER period and the noise estimate took symbols that never leave:
       old-generation symbols after a restart, which also reloaded the
       cleared estimate, WAIT_L1 symbols and DVB-T partial frames.
     - medium
     - The generation is compared at s7 and s12, and the MER period takes
       only symbols with ``ctl_out_en`` high at their first beat (equalizer
       specification, section 3.8). Partial frames are not fixed. Known
       issue.
     - ``eq_restart_drain`` (fails with the generation check removed),
       ``mer_carrier_1k``, no WAIT_L1 or partial-frame test
   * - R9
     - The constellation capture's CSI was described as unsigned Q12.4.
     - medium
     - Binary16 in the interface and register specifications, as stored by
       the capture.
     - document check against the capture RTL
   * - R10
     - The split rule was off by one between two texts, and the odd last
       cell's mark was unstated in the interface.
     - low
     - Seven or more carriers between the cells, and the odd cell's
       exception stated in both (interface specification, section 3.2).
     - ``eq_miso_split``; the odd-cell case is modelled but not known to
       occur in any stimulus
   * - R11(b)
     - The outcome of a ``TBL_MER`` read whose first RAM cycle is the swap
       cycle was ambiguous.
     - medium
     - It returns the period complete before the swap (register
       specification, section 6). Part (a), a ``C_TALIGN`` write, belongs
       to the guard-interval unit and is not fixed here.
     - ``eq_mer_snapshot`` (each read in the swap cycle checked against the
       period word read before it)
   * - R11(a)
     - A ``C_TALIGN`` write in the cycle in which a frame start at the old
       position 0 is decided had no stated outcome.
     - medium
     - The write applies to that frame's first symbol, and the frame start
       already given leaves a locked frame with no symbol (register
       specification, section 6, and guard-interval unit specification,
       section 4.5).
     - ``gi_align``
   * - R12
     - A disagreeing write that gives the next symbol position 0 cut the frame
       in progress with no drop and no discontinuity flag.
     - low
     - The symbol that starts the new frame carries ``JT_DISC``. A write that
       disagrees with the pilot phase modulo 4 is still taken (known issue).
     - ``gi_align``, ``a_cut_zero``
   * - R13
     - The list walk reads entry 0 at the first beat of a symbol, so a
       continual pilot at carrier 0 may be missed in ``bol_trk``, and
       symbols that follow each other with no idle cycle in ``bol_cell``
       are not tested.
     - low
     - None needed in the RTL. Both copies already read entry 0 a cycle
       before the first beat is compared. The architecture and unit texts
       now say so, and unit tests cover carrier 0 and back-to-back symbols.
     - ``trk_cp_carrier0_b2b``, ``cell_t2_cp_low``, ``cell_dvbt_cp_low``
   * - R14
     - A loss of lock declared while the demapper port drained the symbols
       held back by a stalled ``TREADY`` cut a T2 data symbol after 530 of
       its 763 cells (``loss_return_hold_1k``). The specification gave the
       discontinuity flag to the first symbol of the new generation, which
       is a P2 on the L1 port, so nothing on the demapper port told the
       receiver to drop the open symbol, and the testbench failed it at the
       next tag.
     - medium
     - The cell mapper records an open demapper-port symbol, and a restart
       that finds one flags the next symbol that passes on that port
       (bol_cell Cell Mapper and Output Mux, section 3.6, and interface
       specification, section 3.3). The scoreboard drops a symbol left
       without ``TLAST`` only when the next one carries the flag.
     - ``cell_t2`` (a restart after part of a symbol has left, failing
       without the fix), ``loss_return_hold_1k``

13 Review of the Acquisition and Accuracy Changes
=================================================

Two reviewers, each given the requirements and the changed specification,
worked cases through this round's changes. The first took the fractional
carrier step from the guard correlation at 16K and 32K, the pair alias choice
at 1K to 8K, the causal noise-factor correction and the restart of the
sampling loop's starting value. The second took the guard search
at lags around ``N`` at 16K and 32K, the resampler's start from the winning
lag, the widened P1 region and the equalizer's noise averaging.
Their findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - At 32K and +50 ppm the guard copy lies 1.64 samples off lag ``N``.
       ``gi_corr`` carried the lag-``N`` sum, whose normalized correlation is
       0.22, and the beat gate on the larger of its real and imaginary parts
       needs 1/2, so no beat was taken and no fractional step was made in
       acquisition. At 16K and 50 ppm the correlation is 0.37. The gate
       also needed 3.8 dB SNR at a fraction of 1/8 carrier even at 0 ppm.
     - high
     - ``gi_corr`` carries each sample's sum at its best lag of ``N - 2`` to
       ``N + 2``, and the gate uses the magnitude approximation of the guard
       metric (tracking specification, section 3.6.1, and architecture,
       section 11.5).
     - ``trk_gifrac_16k_*`` and ``trk_gifrac_32k_*`` at -60 to +60 ppm,
       ``trk_gifrac_32k_5db``; ``gi_corr`` against the metric model in
       ``gi_metric_*`` (35,147 sampled beats at 16K and +60 ppm)
   * - R2
     - At 8K, a guard of 1/128 and a residual of +0.30 the two pair
       candidates +0.30 and -0.692 have fractions 0.0078 carriers apart,
       so the angle's noise at 5 dB picked the side in about 16 % of cases,
       and a wrong pick stepped one carrier wrong.
     - high
     - The second candidate is taken only where its fraction lies nearer the
       angle by 1/64 carrier or more. The limit
       ``|phi_c| >= N / (N + N_G) - 1/2`` that the review proposed was not
       used, because near half a carrier the pair is biased by up to 0.09
       carriers and that limit then stepped ``trk_pull_half_gi_1k`` one
       carrier wrong (tracking specification, section 3.6).
     - ``trk_pull_8k_g128`` (the second candidate 0.008 carriers nearer the
       angle, kept off), ``trk_pull_half_gi_1k``
   * - R3
     - The guard-correlation fraction is known before windows start but was
       applied only after the CP check on the frame's single P2 symbol at
       16K and 32K. Near half a carrier that check failed its margin on
       every frame, so the channel restarted after eight frames, and the
       step after a later P2 left the centre-carrier average loaded with an
       interference-corrupted value for about 20 frames.
     - high
     - The step is made through ``trk_frq`` when the guard is found. The CP
       check decides the integer only, and for a P2 symbol windowed before
       the step the angle picks between the two integers next to the
       residual from 3/8 carrier. A check that fails its margin on that
       first P2 symbol is followed by the next frame's, derotated after the
       step. The first P2 symbol keeps the residual (architecture, section
       7, and tracking specification, section 3.6.1).
     - ``trk_gifrac_32k``, ``trk_gifrac_16k_p50`` (a failed check on the
       first P2 symbol, correction within 0.0012 carriers), ``t2_awgn_32k``
       (P2 MER 23.49 dB against 23.56 dB of the float receiver); no
       top-level run near half a carrier or at 50 ppm at 16K or 32K
   * - R4
     - The causal correction of the noise factor counts the observations of
       a column since the frame's restart as in T2, where the first
       observation is taken against the P2 estimate. In a DVB-T frame the
       first observation loads the column, so the count that the formula
       takes is one off there, and the factor of the first data symbols of
       a DVB-T frame is corrected by the wrong amount.
     - low
     - A DVB-T symbol takes ``d + 1 - Dy``, at least 0, in place of
       ``d + 1``, so each phase counts one observation fewer (equalizer
       specification, section 3.6).
     - ``eq_csi_causal_dvbt_8k`` (with the T2 count: mean CSI -0.72 dB from
       the true SNR against the 0.3 dB limit, CSI 10.8 % from the float
       receiver)
   * - R5
     - A restart in the cycle of ``gi_found_valid`` or during the start
       multiply that follows it had no specified outcome. A start loaded
       after the restart (32K, guard found at -1.97 samples, 60 ppm) would
       carry into the next acquisition, and a signal returning at -60 ppm
       would then lie 120 ppm off, beyond the 85.3 ppm that the lags reach,
       with no guard found until ``CTL_TOUT_LOCK``. The effect of a
       ``CTL_NOMT`` write during the multiply was not given either.
     - medium
     - The RTL already gave the restart precedence, and the specification
       now says so. A restart cancels the multiply, a ``gi_found_valid`` in
       its cycle is dropped, and ``t_0`` is zero from the next cycle. The
       start is formed from the ``CTL_NOMT`` of the ``gi_found_valid`` cycle
       and is not formed again after a write, which leaves 0.6 ppm for a
       1 % change at 60 ppm, and a larger change needs a restart (bol_rsmp
       Resampler, section 2.4). No RTL change.
     - ``rsmp_start`` (a restart in the cycle of the guard found and in
       each of the 12 cycles after it, a ``CTL_NOMT`` write during the
       multiply), ``a_start_cancel``, ``a_start_zero``
   * - R6
     - The ``gi_corr`` port of ``bol_gi`` was described in the architecture
       and the tracking specification but not in the guard-interval unit's
       own specification, which a designer of the unit reads.
     - low
     - The guard-interval specification (section 3.1) now gives the port,
       its lags at 16K and 32K and its fields.
     - documents only
   * - R7
     - The P1 text said that the angle test keeps the CW shoulder (about a
       third of the peak) out, but at ``CTL_P1FRAC`` one half 7/8 of the
       limit is 0.4375 of the peak, so the level keeps it out, and the probe
       of 317 against 318 frames is no evidence for the angle test. The
       guard-interval text gave 0.14 samples as 8.7 ppm at 16K. The
       ``C_EQCFG`` row gave no legal range, while the noise averaging shift
       must be 8 or more for the CSI accuracy.
     - low
     - The P1 text says that the angle test acts only between 0.4375 and
       0.5 of the peak, and the known issues say that the probe does not
       test it. A sweep of the CW frequency with a shoulder above 0.44 of
       the peak was not run (known issue). The offset is 8.5 ppm at 16K and
       4.3 ppm at 32K, where 4.2 was given. The ``C_EQCFG`` row gives 8 to
       15 from the equalizer specification (section 3.7) and asks for the
       field to be written before ``RUN``. The known-issue text on the guard
       at 50 ppm at 32K is not changed by this row.
     - documents only

14 Review of the Ring Rotation, Image, Guard Decision and Frame Changes
=======================================================================

One reviewer, given the requirements and the changed specification, worked
cases through the fractional step at the guard found with the rotation of
older ring samples, the image measurement after the transform, the guard
decision on the P2 guard at 16K and 32K, the re-anchor of the acquisition
frame, the causal time filter at a DVB-T frame start and a frame timing
that keeps the window offset on the flywheel once locked. The last of these
was not taken into the design (R2), so its findings stand for the record.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - The rotation stayed armed until a restart and compared the distance
       to the step index modulo 2^32, so a read 2^31 + x samples after the
       step (235 s at 9.14 MS/s) rotated every window by a ramp equal to the
       step, a frequency error of up to half a carrier (about 5 dB MER at
       0.3 carriers).
     - high
     - Fixed. The rotation is disarmed once the write index has passed
       the step index by 2 ``MAX_FFT`` + 64, after which no older sample
       can be read, and a lane is rotated only while armed and at a
       distance below 2^(``MAX_FFT_LOG2`` + 2) (guard-interval unit,
       section 2.3, and architecture, section 4.1).
     - ``gi_ring_rot`` (write index moved 2^31 + 64 past an 8K step and
       then past the disarm point, every later read unrotated), three
       assertions of the rotator's checker
   * - R2
     - With the locked frame kept on the flywheel, a channel move inside the
       P1 gate but beyond half an impulse-response job (1K, guard 1/8,
       ``Dx`` 6, a move of 100 samples) is read as an alias, the window
       moves the wrong way and stays 106.7 samples past the guard, with no
       miss and no loss.
     - high
     - The flywheel frame timing was not taken. The locked frame starts at
       each P1, and a window base keeps its windows in place across the P1
       unless they would lie more than ``N_G`` from its timing, where the P1
       is taken (guard-interval unit, section 4.3.1). A move read folded
       within a frame is therefore corrected at the next P1.
     - ``gi_win_lock`` (a move of 60 samples read folded at 1K, guard 64)
   * - R3
     - The image report is turned by the derotator phase at the time of the
       report, and the frequency gate is fixed in units of the ADC rate, so
       at the 1.85 MS/s elementary rate of a 1.7 MHz channel (1K, guard 1/4,
       a delay of 5 symbols) the turn error reaches 114 degrees at 36 to
       45.8 Hz and the loop grows the image while locked.
     - high
     - Fixed by scaling the frequency gate with the elementary rate
       (from ``CTL_NOMT``, 0 to 3 halvings) and by the longer report
       delay at 1K, so the turn error stays below 23.1 degrees at every
       rate and guard 1/4 (architecture, section 6.4). Turning each
       report by the phase at its own window was not built, because the
       phase would have to travel with the job through the transform and
       the unload.
     - ``chest_image_gate_1m7`` (fails with the old gate),
       ``adc_img_turn`` (the loop at 23.1 and 114 degrees), an assertion
       that the gate is never wider than before
   * - R4
     - The guard-correlation beats of the Verilator build differed from the
       model in 2,255 of 2,903 beats, and the step at the guard found rests
       on these beats at every size.
     - high
     - Not a design fault. Verilator printed a signed part-select of the
       157-bit beat with the bits above the field, and the testbench now
       prints sized copies. All 2,903 beats match in both simulators and
       with random initial values 0, 1 and 2.
     - ``gi_metric_dvbt_awgn``, ``gi_metric_dvbt_awgn_verilator``
   * - R5
     - A CW tone correlates at lag ``N`` in every window, so at 1K to 8K it
       biases the step from the guard correlation (computed 0.135 carriers
       at signal power in ``cw_p1_band_1k`` and 0.04 carriers at -6 dB),
       and only the FLL removes the rest.
     - medium
     - Not fixed. Listed in the known issues with the figures computed
       by the review. The refinement of the word from the first pair
       after the step (tracking specification, section 3.6.1) takes out
       a residual below 1/16 carrier, so it does not remove a bias of
       0.135 carriers.
     - none yet (``cw_p1_band_m6_1k`` and ``cw_p1_band_1k`` run the case
       without measuring the step)
   * - R6
     - The step index is ``ring_widx + 64``, a bound on the derotator's
       delay to the ring, so a window that straddles the true switch point
       carries a phase step of up to 0.196 rad at 1K and half a carrier
       (20 to 29 dB MER for that window).
     - medium
     - Not fixed. The change of word reaches the ring over several
       samples through the channel filter and the resampler, so it has
       no single first sample. Listed in the known issues with the
       figures computed by the review.
     - none yet
   * - R7
     - With the flywheel frame timing, its checker asserted that only a
       tracking request or a restart changes the window offset, while the
       re-anchor of the acquisition frame clears it.
     - medium
     - None needed, as for R2. The re-anchor clears the offset, and its
       checker asserts it.
     - ``gi_win_slip``, ``a_reanchor_off``
   * - R8
     - A 0 dB echo at 0.94 of the guard or more with the P1 timing on one
       path lets the decision on the P2 guard give 19/128 for 1/8 at 32K,
       and the P1 timing check passes for some frame lengths (a data length
       of 48 symbols gives no refutation) or re-anchors twice before a
       slip.
     - medium
     - Not fixed. The run does not check the decision on the P2 guard, and
       a wrong longer guard stays a known issue.
     - none yet
   * - R9
     - When ``ctl_gi_en`` rises within about ``N_G + 2,048`` samples of the
       deciding P2, no guard-correlation beat is taken before the decision,
       so the step waits for the CP result and the single P2 symbol of the
       frame at 16K and 32K leaves with the P1 fraction error.
     - medium
     - Not fixed. Listed in the known issues.
     - none yet
   * - R10
     - A ``trk_rot_valid`` pulse in the cycle of ``ctl_restart`` had no
       specified outcome.
     - medium
     - The restart wins, and the RTL already gave it precedence in both
       units. The guard-interval specification (section 2.3) and the
       port table of the architecture (section 11.5) now say so.
     - ``gi_ring_rot`` (a restart in the cycle of the pulse, the step
       not taken and the next pulse taken)
   * - R11
     - The rotator had no rows in the fixed-point account, the
       guard-interval text and its checker disagreed on P1 reads during the
       wait, the P1 timing text still took the fractional step from pairs,
       and a bank change at a DVB-T frame start drops the held estimates of
       the causal time filter.
     - low
     - The fixed-point account has the rotator's rows (12-bit phase,
       Q1.14 table of 1,025 entries, 12-bit saturation, 66.8 dB against
       a float rotation in ``gi_ring_rot``). The wait holds every
       transform read back, P1 reads included, as the RTL does, and the
       text and checker say so. The P1 timing text now takes the
       fractional step from the guard correlation. The bank change at a
       DVB-T frame start is listed in the known issues.
     - documents only

15 Review of the Port-Defect Mends
==================================

One reviewer, given the requirements and the changed specification, worked
cases through the mends of this release: the P1 detection that drops an
empty phasor sum over a longer energy window, the echo filter of the P1
events, the request of every late window, the time-filter epochs with the
gap mark, the CPE step of a window move on a symbol without products, the
window base of locked frames, the sampling pull-in from single pairs, the
DVB-T lock frame and phase mark, and the ADC reset taken on clock edges.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - C1
     - Non-causal DVB-T at ``Dy`` 4 with symbols 20 to 22 waiting and 20
       waiting for the CPE of 23. A disagreeing ``C_TALIGN`` write starts a
       partial frame at position 28 with no dropped job, and ``dat_room``
       lets symbol 28 unload into the phase-0 columns that hold the
       observation of 20. Symbols 20 to 22 then take 28's pilots as their
       own, or wait for a CPE that never comes.
     - high
     - A data job whose tag carries ``JT_DISC``, as the first job of a
       partial frame does, waits in the scheduler until the estimator delay
       is empty (``dat_empty``), and meanwhile the waiting symbols are
       released (``dat_break``). A released symbol starts on its own CPE,
       so the hang of the case cannot happen (channel estimator
       specification, sections 3.2 and 3.6, architecture, section 6.2).
     - ``chest_dvbt_realign``, checkers ``a_launch_break``,
       ``a_empty_room`` and ``a_empty_slots``; the scheduler's new path is
       not in its proof
   * - C2
     - An ADC reset of 40 ns closes and reopens the FIFO within about
       100 ns, so about 16 ADC samples are lost while ``adc_sig_present``
       stays high: no ``EV_SIG_LOSS``, no flag and no restart, and the cells
       after the slip are wrong with valid CSI.
     - high
     - Every ADC reset that the core side takes holds the presence counter
       at its timeout while the FIFO is closed, so presence falls at the
       fourth core edge and the channel reports loss of signal and
       re-acquires. The open indication is specified (ADC front end,
       section 2.1).
     - ``adc_fifo_short_rst``, checker ``a_closed_absent``; a short reset
       through ``bol_ctl`` at the top level is not run (known issues)
   * - C3
     - Causal T2 at ``Dy`` 16 after a dropped job: the 15 data symbols marked
       ``ce_gap`` still enter the per-carrier MER table, whose period then
       reads about 12 dB on a 25 dB channel.
     - high
     - A symbol with ``ce_gap`` set stays out of the MER table and does not
       advance its period (equalizer specification, section 3.8).
     - ``eq_csi_gap_1k``, checker ``a_gap_mer``
   * - C4
     - 32K, guard 1/128, FEF parts of 8,940 samples: the FEF P1 becomes the
       echo filter's reference, and the T2 P1 8,940 samples later lies
       inside ``N + N_G`` of 32K and is dropped as its echo. A failed decode
       3,000 samples before a 32K T2 P1 does the same.
     - high
     - The reference start and size of the echo filter are set by decoded
       T2 P1s only (guard-interval unit specification, section 4.2).
     - ``gi_win_fef_32k``
   * - C5
     - A window offset request that lands in the first cycles of the base
       computation changes its decision (offset 90 and ``d`` = 10 give a
       base of 10 or 90 by the cycle), and the order against a restart was
       not given.
     - medium
     - The offset is sampled at the start of the computation and a request
       is applied after it. A restart or re-anchor aborts the computation
       and clears the base, as the RTL already did (guard-interval unit
       specification, section 4.3.1).
     - ``gi_base_order``
   * - C6
     - After the base is set to the offset, a request measured on the
       previous frame's last symbol moves the new frame's windows 30 samples
       off the P1 timing.
     - medium
     - Each request carries the frame of the job it was measured on
       (``trk_win_frame``), and a request from a frame before the one that
       reset the base is dropped.
     - ``gi_base_epoch``
   * - C7
     - The float receiver's P1 detector kept the energy of 2,048 samples and
       reported empty-sum detections, so it no longer implemented the
       specified algorithm (18 model detections against 0 in
       ``p1_dropout``).
     - medium
     - The model follows the P1 unit specification, sections 2.1 to 2.3.
     - ``p1_dropout`` (0 model detections), ``p1_*``
   * - C8
     - 32K build, a frame started from an old reference: a kept window can
       start 65,473 to 65,536 samples back, past the transform's overrun
       reach of 65,472, so a catch-up window can be dropped and counted.
     - low
     - The catch-up skip is judged on the window start (guard-interval unit
       specification, section 4.1).
     - ``gi_win_catch_32k``
   * - C9
     - ``JT_NOPHASE`` was used but not defined in the job-tag table, and
       whether it reaches ``TUSER`` was not said.
     - low
     - The tag table of the guard-interval unit specification (section 4.1)
       gives it, and the interface specification (section 3.2) says it does
       not reach ``TUSER``.
     - documents only

16 Review of the P1 Event, CSI Mark, DVB-T Bound, DC Gear and Catch-up Changes
==============================================================================

One reviewer, given the requirements and the changed specification, worked
cases through the P1 event rule of the control unit, the CSI mark of the
first symbols after a restart, the bound on WINDOWS in DVB-T, the DC gear
set at lock and the catch-up skip of the guard-interval unit. Its findings
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - E1
     - 1K T2, locked, ``CTL_TOUT_LOCK`` zero. Every P1 at lock sets
       ``EV_P1_FOUND``, so the bit is still set when ``EV_SIG_LOSS``
       restarts the channel. Firmware that follows the interface
       specification (section 4.1) commits during RESTART, the load is
       dropped because only a pulse in P1_OFFSET is held, and the next T2
       P1 leaves the channel in WAIT_CFG for good with the old S2. A T2 P1
       of another S2 at lock does the same, since it raises
       ``EV_P1_FOUND`` and ``EV_LOSS`` in one cycle.
     - high
     - WAIT_CFG ends with ``EV_LOSS`` after 2^23 samples without a load
       (control unit specification, section 4.5), so a lost commit costs a
       new acquisition and no longer hangs the channel. The drop of a load
       before P1_OFFSET stays, and firmware must clear the event after
       every restart. Known issue.
     - ``ctl_acq_bounds`` (commit lost in RESTART in T2 and in AGC in
       DVB-T), ``a_cfg_wait_bound``
   * - E2
     - The register table set ``EV_P1_FOUND`` on every decoded P1 after the
       search with no end, which includes FEF P1s of a later P1_SEARCH. The
       control unit text said that no such P1 moves the state, and then
       that a P1 of another S2 restarts the channel.
     - low
     - The event is set from P1_OFFSET to LOCK of the same acquisition, and
       a T2 P1 of another S1 or S2 that restarts the channel sets it with
       ``EV_LOSS`` (register specification, section 3.4, control unit
       specification, sections 2 and 6, interface specification, section
       4.1).
     - documents only
   * - E3
     - The interface gave 256 pilots for the CSI mark at the reset value of
       ``C_EQCFG``, which is 0. At 0 only the first symbol is marked, and
       every later one is unmarked with a noise estimate from one pilot.
     - medium
     - The count is ``2^CTL_NVSH``, 256 at the firmware value 8, and the
       reset value marks only the first symbol (interface specification,
       section 3.1).
     - documents only
   * - E4
     - With 18 continual pilots per 1K symbol (equalizer specification,
       section 3.5) symbol 15 starts on 270 pilots and is unmarked, while
       ``eq_csi_settle_1k`` requires the mark on symbols 0 to 15, which
       holds only at 17 pilots or fewer.
     - medium
     - The default set of the project's tables, which the unit tests use
       with ``Dx`` 6 and ``Dy`` 2, holds 19 continual pilots per 1K symbol,
       of which 16 are taken (two lie outside the band-edge limits and one
       is a scattered pilot in every symbol). Symbol 15 starts on 240
       pilots and symbol 16 on 256, so symbols 0 to 15 are marked. The
       equalizer specification (section 3.5) gives these counts and, for
       the eight T2 patterns, 13 to 19 pilots per symbol and the first 14
       to 20 data symbols marked. Documents only.
     - ``eq_csi_settle_1k``
   * - E5
     - The interface counted only data symbols. A first locked frame of 10
       data symbols at 1K (180 pilots) leaves the P2 cells of the second
       frame marked too, by the rule of the equalizer specification
       (section 3.7).
     - low
     - The interface specification (section 3.1) says that P2 symbols are
       flagged by the same rule, so their cells in the second frame carry
       the flag when the first locked frame holds fewer pilots.
     - documents only
   * - E6
     - DVB-T. No CP result restarts the count of WINDOWS, so its 2^23-th
       sample can fall in the cycle of a good CP result with ``gi_sp_ok``
       high. Whether the channel enters TRACK or restarts with ``EV_LOSS``
       is not stated, and ``a_cp_wait_dvbt`` depends on it.
     - medium
     - A good CP result (with ``gi_sp_ok`` high in DVB-T) enters TRACK in
       every cycle of WINDOWS, the last one, in which the bound is seen,
       included, and the bound restarts the channel only when no such
       result came (control unit specification, section 4.1). The RTL let
       the bound win in the last cycle and was changed. The bounds of
       WINDOWS and WAIT_CFG now share one count.
     - ``ctl_acq_bounds`` (DVB-T result in the cycle before the 2^23-th
       sample, in that of the 2^23-th sample, in the last cycle of WINDOWS
       and one cycle later, T2 result in the last cycle),
       ``a_cp_wait_restart``, ``a_cp_wait_last``
   * - E7
     - ``CTL_DC_EN`` cleared and set while the channel is locked. If the
       set-at-lock rule acts while lock is high, the estimate starts from
       zero with the 0.35 s constant, and a 1 % ADC offset stays for about
       1 s at about 1 dB above a 1K carrier. If it acts only when lock
       rises, the gear runs from ``s = 10`` during lock and the level-step
       error returns for 0.35 s. The specification states neither.
     - medium
     - An enable set during lock restarts the gear, which runs the law of
       a reset and takes the tracking value at its end or at the next rise
       of lock (ADC front end specification, section 2.2). A 1 % offset
       left 0.5 LSB 1 ms after the set enable, against 402.5 LSB before.
       During the run of the gear (0.35 s at ``CTL_DC_SH`` 10) a level step
       still moves the line faster than the tracking constant, which is a
       known issue.
     - ``adc_dc_lock_toggle``
   * - E8
     - The front-end text reached ``s`` ``2^(s + 1)`` samples after the
       start, while the gear law (a hold of ``2^12`` samples at ``s = 10``,
       then ``2^s`` samples a step) reaches it after ``2^s + 3,072``.
     - low
     - The ADC front end specification (section 2.2) gives ``2^s + 2,048``
       samples plus one for each step, which ``adc_dc_lock_toggle`` checks
       at ``s = 16``. The hold of ``2^12`` samples at ``s = 10`` includes
       the ``2^10`` of that step, so the ``2^s + 3,072`` first written here
       was 1,024 samples long. The time to ``s = 17`` is 2.8 ms, where
       2.7 ms was given. The 5.5 ms constant at 6 ms and the 175 ms to
       ``s = 23`` already followed the law.
     - documents only, ``adc_dc_lock_toggle``
   * - E9
     - 32K build. A 16K window that ended 32,740 samples back started
       49,124 back, past the bound of 49,088, so the start bound skips it,
       while the text said the bound acts only on sizes above
       ``MAX_FFT / 2``.
     - low
     - The bound acts on sizes of ``MAX_FFT / 2`` and above (guard-interval
       unit specification, section 4.1). The proposed ``gi_win_catch``
       case with that window was not added.
     - none

The review found no fault in the spread of the weighted noise average (16.3
effective pilots at 18 pilots, 1.08 dB, and 221 at 256, 0.29 dB), the two
marked symbols at 8K (137 pilots), the bound of 15 on ``CTL_NVSH`` against
the saturation of the count at 65,535, and the early window move. For the
DVB-T bound it confirmed 819.2 symbols at 8K with guard 1/4, 72 symbols for
eight sweeps at a CP range of 64, and failed and good sweeps alternating.
For the DC gear it confirmed ``s = 18`` at 6 ms after the AGC pause, the
0.35 s constant and the move of 1 LSB against 22 LSB in ``adc_dc_lock``.
For the catch-up skip it confirmed a wait of about 502,500 cycles (15,075
samples, against 16,384) behind the data, CIR and P1 jobs of three other
32K channels, about the same with MISO, about 3,860 samples against 4,096
on an 8K build, the start of the deciding P2 window at most about 40,060
samples back against 49,088 at 32K and 20,540 against 24,512 at 16K, and a
``trk_rot_wait`` hold of at most 400 cycles.

17 Review of the Guard Search, Acquisition Grid, Discontinuity Flag, WINDOWS Bound and DC Gear Changes
=======================================================================================================

One reviewer, given the requirements and the changed specification, worked
cases through the guard search and acquisition grid of the guard-interval
unit, the discontinuity flag of the cell mapper, the bound on WINDOWS, the
CSI mark of the first symbols and the pilot counts of the equalizer, and the
DC gear of the ADC front end. Its findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - F1
     - Guard search. As written a taken carry is a miss, because step 3
       places it in none of the three windows and step 4 makes every
       other peak a miss. After the two misses of a P1 the carry is the
       third, so a frame of fewer than 13 symbols never completes a run.
     - high
     - The RTL already counted a taken carry at or above the threshold as
       a hit at position ``k`` of the moved anchor, and a carry below it as
       a miss. Section 3.1, steps 3 and 4, now says so.
     - ``gi_metric_*`` check the run state at every evaluation
       (``gi_metric_t2_p1_carry`` takes 4 carries)
   * - F2
     - 8K, guard 1/4, period 10,240. The 12th hit is the last symbol
       before P1 #3, which is detected about 4,811 samples after its
       start and so before the hit is evaluated. The middle grid is linked
       to that later P1, rule 4 accepts ``b = 2,048 - delta``, and every
       window of frame #3 and the first locked frame starts 1,024 samples
       into the previous symbol. 16K and 32K fail the same way.
     - high
     - The metric keeps the detection before the last one and links the
       grid to the last detection whose start precedes the peak of the
       run's last hit (section 3.1).
     - ``gi_metric_t2_link_8k`` (grid 2,048 samples off before the
       mend, 0 after)
   * - F3
     - 16K, guard 1/4. An undetected T2 P1 between acquisition frames
       puts the next P1 ``2,048 + w`` from the nearest symbol start,
       within ``N_G``, so ``b`` moves by the P1 length and the windows of
       later frames are 2,048 samples early. At 2K they are ``N_G`` late
       for every guard, and 8K 1/4 and 32K fail as well.
     - high
     - An acquisition T2 P1, and the first locked frame from an
       acquisition P1, carry the base only when ``|d| < min(N_G / 2,
       1,024)``, and the frame is placed from its P1 timing otherwise
       (sections 4.2 and 4.3.1).
     - ``gi_win_acqmiss_2k``, ``gi_win_acqmiss_16k``,
       ``gi_win_acqmiss_lock_2k`` (worst window 216, 2,048 and 216
       samples off before the mend, 10 after)
   * - F4
     - The frame after a decoded FEF P1 keeps ``b`` by the text, but the
       acquisition table has no row for it. 1K, guard 1/8, with a FEF part
       of ``7 P + 100`` samples moves ``b`` by ``100 + w``, and the windows
       of the L1 P2 symbols lie 100 samples early (about 12.6 dB SIR).
     - medium
     - The RTL starts no base computation for a frame from the wait after
       a FEF P1, so that frame keeps ``b``. Rule 3 now excludes it, and
       the table of section 4.3.1 has its row.
     - ``gi_win_acqmiss_fef_1k`` (FEF part of ``7 P + 100``, worst
       window 10 samples off, passes before and after)
   * - F5
     - The middle grid keeps the first 12 hits, one of which can be a cut
       carry, while the true peak of that symbol is passed over. In
       ``t2_fef_carry_1k`` the middle is up to ``N_G/8`` early, and up to
       ``3 N_G/8`` if the anchor is read as the cut one, which can push a
       path of a 0 dB pair out of the guard.
     - medium
     - A hit on the last sample of its period enters the earliest and
       latest set only at the next evaluation, replaced there by the uncut
       peak of the same symbol when that peak is passed over (section
       3.1).
     - ``gi_metric_t2_fef_carry_1k`` holds the middle grid within one
       sample. No stimulus was found that shows the fault before the mend,
       and this is listed in the known issues
   * - F6
     - After a miss, position ``k - 1`` is the missed one, and the text
       does not say whether an ignored late peak of that symbol breaks two
       misses in a row (a hit at 5, a miss, an ignored peak near 6, two
       misses).
     - medium
     - The RTL leaves both counts alone at an ignored peak. Section 3.1
       now defines ``k - 1`` as the previous position, counted or missed,
       and says that the case given ends the run.
     - the run-state check of every ``gi_metric_*`` case. The directed
       sequence of the case is not run
   * - F7
     - The cell mapper counted DVB-T symbols as L1-port symbols only, so
       the demapper-port flag of a DVB-T channel would never clear. The
       output enable was undefined, so the symbols of the frame before the
       first locked one that arrive after ``ctl_out_en`` rose could clear
       the flag before the first data symbol of the locked frame.
     - medium
     - Text, and RTL for one cycle. The RTL already took every symbol but
       a P2 as a demapper-port symbol, dropped the symbols before the
       first locked frame and set the flag for them, and the cell mapper
       specification (sections 3.1 and 3.8) now defines the output enable
       by the drops of section 3.1. A symbol whose first carrier met the
       rise of ``ctl_out_en`` in the same cycle still saw the lock wait
       clear and left as data. The RTL now takes the frame number on
       ``gi_part_frm`` in that cycle.
     - ``cell_dvbt_lock_edge`` (1,511 data cells of frame 1 left on the
       RTL before the change), ``cell_dvbt_lock``, ``cell_disc`` (T2 lock
       with symbols of the previous frame after the rise), ``a_disc_data``
   * - F8
     - T2. No ``trk_cp_valid`` for 2^23 samples, then a failed CP result
       in the last cycle of WINDOWS. One paragraph lets every CP result
       start the count again, another restarts the channel when no good
       result came.
     - medium
     - Text. The RTL restarts the channel with ``EV_LOSS``, because only a
       good result stops the bound and a failed one in that cycle does
       not start the count again (control unit specification, section
       4.1). ``a_cp_wait_restart`` already required the restart for every
       result that is not good.
     - ``ctl_acq_bounds`` (failed result in the last cycle),
       ``a_cp_wait_restart``
   * - F9
     - A window move within the first ``a + 2`` symbols restarts the noise
       estimate and its mark. 8K, ``Dy`` 4, a move at data symbol 2 flags
       symbols 0 to 3, and 1K PP6 flags 0 to 21, against "at most the
       first two" and "14 to 20" in the interface specification.
     - medium
     - Text. The spans count from the restart or from the last restart of
       the estimate, and one move adds at most ``a + 2`` symbols
       (equalizer specification, section 3.5, interface specification,
       section 3.1). The RTL and the float model already followed this.
     - ``eq_csi_settle_1k_move`` (move at symbol 2, symbols 0 to 17
       flagged)
   * - F10
     - ``CTL_DC_EN`` toggled in lock, then lock lost and back while
       ``ctl_fe_freeze`` is high. The exception set the tracking value at
       the rise of lock, while the freeze rule holds the gear until the
       freeze falls.
     - low
     - Text. The RTL clears its in-lock mark whenever lock is low and sets
       the tracking value in the first cycle with ``ctl_lock`` high and
       ``ctl_fe_freeze`` low after that, as the ADC front end
       specification (section 2.2) now says.
     - ``adc_dc_lock_toggle`` (lock back under a freeze, gear held at 16
       and 24 after it), ``adc_dc_lock``
   * - F11
     - The 1K pilot table gives PP2 (``Dx`` 6, ``Dy`` 2) 18 or 19 pilots
       taken and symbols 0 to 13 flagged, while the default set of the
       unit tests, with the same spacing, takes 16 and flags 0 to 15. The
       text did not say that these are different lists.
     - medium
     - Text. Each T2 pattern has its own list, and the default set is list
       0 of the table set, which belongs to no pattern. The table gains a
       row for it, and the text says that the PP2 row does not apply to
       the unit tests (equalizer specification, section 3.5).
     - documents only, ``eq_csi_settle_1k``

18 Review of the Window Probe
=============================

One reviewer, given the requirements and the changed specification, worked
the window probe of the T2 acquisition frames (architecture, section 4.2.1)
through the customer's -6 dB echo, a stronger later path, a 0 dB pair near
the guard, 32K with one to four channels, and the operations that meet a
probe wait. The findings are listed below. The 32K round trips are the
reviewer's computation from the job lengths of the scheduler section and
were not run.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - G1
     - 1K, guard 128, ``CTL_WADV`` 64, ``P2DX`` 6, 0 dB pair 120 samples
       apart with the grid 43 samples late. The probe's job spans 170.7
       samples, the first path is read folded at 131.7, and the request
       of +42 leaves a path 81 samples outside the guard, where the grid
       alone left 39. The next probe falls in the dead band.
     - high
     - A probe makes no request that moves the window by more than
       ``N / (2 S) - N_G / 2`` samples, so a folded reading is always
       refused (architecture, section 4.2.1, Tracking, section 3.8).
     - ``trk_probe_fold_1k`` (request +42 before the mend, none after),
       ``trk_probe_fold_1k_p2dx3``
   * - G2
     - 32K, guard decided on the P2 symbol of the second frame, four
       channels at 12 MS/s. The probe's round trip behind the other
       channels' symbol jobs takes about 19,600 samples against 11,328
       left before the wait bound, so the only P2 symbol before lock
       leaves on the grid.
     - medium
     - The probe carries a quarter of the symbol's budget, and its
       impulse-response job inherits it, so the scheduler serves both
       first. The reviewer's computed worst case is then 11,313 samples,
       at the bound. Not run at four channels.
     - ``gi_win_probe`` (budget of every probe); ``t2_awgn_32k_nch4``
       (four channels, no overrun or deadline event); the worst alignment
       is not built
   * - G3
     - The unit rule named only frames of a bank with ``CFG_LDATA`` zero
       started from a decoded P1, while the first frame that starts at the
       windows' enable comes from the idle state. Built as written, that
       frame, which carries the first L1 cells, is not probed.
     - medium
     - The first frame after the windows' enable is probed whatever its
       bank, and every later frame of a bank with ``CFG_LDATA`` zero
       (guard-interval unit specification, section 4.2.1).
     - ``gi_win_probe``, ``echo6db_first_lock_1k``
   * - G4
     - 1K acquisition with the L1 port held for more than a frame. The
       probe cannot start, the next decoded T2 P1 ends the wait and the
       probed symbol and the rest of its frame are never requested, with
       no overrun event and no discontinuity flag.
     - high
     - A decoded T2 P1 during the wait is held until the wait ends. The
       probed symbol and the later windows of its frame that end before
       that P1 are then requested, and only then does the P1 start the
       next frame. Only a restart and the windows' disable end the wait
       without a request.
     - ``gi_win_probe`` (P1 decoded during the wait)
   * - G5
     - The P2 job after its probe reads the same bins, so it repeats the
       probe's CP sweep. At 32K the eight-failed-sweep bound of the
       acquisition then restarts after four frames where it took eight.
     - low
     - The P2 job that follows its probe takes no part in the CP check
       when the probe did (Tracking, section 3.2).
     - ``trk_probe_sweep_1k`` (five failed sweeps where six were
       counted)
   * - G6
     - A probe's request that arrives after a re-anchor of its frame (a
       refuted P1) replaces the offset of the re-anchored frame, measured
       against the old base.
     - low
     - A request of a frame before the re-anchored one is discarded
       (guard-interval unit specification, section 4.3.1).
     - ``gi_win_probe`` (stale request after a re-anchor)
   * - G7
     - A frame configuration committed before L1 loads at once, so no
       frame of the acquisition would be probed and the first P2 symbols
       on the L1 port stay on the grid.
     - low
     - Covered by the mend of G3: the first frame after the windows'
       enable is probed whatever its bank.
     - ``gi_win_probe`` (locked first frame from the idle state)
   * - G8
     - The text said that a probe without a request leaves its frame on
       the grid, true only of the first frame, and gave the P2 pilot
       spacing as six below 32K and three at 32K.
     - low
     - Text. A frame without a request stays where the offset in force
       places it, and the P2 pilots lie three carriers apart, six in 32K
       SISO (architecture, sections 4.2.1 and 7).
     - documents only

After the review, ``t2_mer_echo_1k`` (0 dB pair at 32 samples, guard 128,
P2 pilots six carriers apart) showed that the probe read the path midpoint
2 samples from the grid where the data responses read 3 to 4 samples the
other way, and the P2 MER of the run fell from 0.17 to 0.22 dB below the
float receiver against 0.2 dB. A probe now moves the window only by more
than ``N_G / 16`` samples (Tracking, section 3.8), which
``trk_probe_fold_1k`` checks on both sides of the band. This rule was added
after the review and was not given to a reviewer.
