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
     - ``gi_win``, ``gi_win_p1`` (unit); ``p1_undecodable_1k`` (a garbled P1 at lock),
       ``fef_miss_1k`` (a blanked P1 in a T2 slot)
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
     - ``p1_awgn`` (fractional parts near plus or minus 0.5 and the range edges);
       ``p1_edge_hi_plus_1k``, ``p1_edge_hi_minus_1k``, ``p1_edge_lo_plus_1k``,
       ``p1_edge_lo_minus_1k`` (top level)
   * - R4
     - Locked at +50 spacings, the signal is lost and returns at -40. The
       derotator keeps the old correction and part A appears at -90, outside
       the search.
     - high
     - Loss of lock restarts from step 1, which returns the derotator, Farrow
       and loop integrators to nominal. Measured offsets are added to nominal.
     - ``ctl_sequence`` (unit); ``loss_return_1k`` (locked at +50 spacings, the signal
       returns at -40.3), ``loss_return_32k`` (full suite)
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
     - ``gi_win`` (offset set, not added), ``trk_win_1k``, ``trk_win_32k`` (unit);
       ``sfn_pre_echo_1k``, ``sfn_pre_echo_32k`` (full suite)
   * - R8
     - 50 ppm at 32K turns the edge carriers by 5 rad between symbols. The
       symbol-differential CPE comes out pi off and the sampling loop runs
       away.
     - high
     - The sampling offset comes from the phase difference of CP products a
       bounded number of carriers apart, and the CPE is summed after that
       slope is removed.
     - ``trk_est_32k_50ppm``, ``trk_est_32k_m50ppm`` (unit); ``sync_50ppm_plus_1k``,
       ``sync_50ppm_minus_1k``; at 32K ``sync_50ppm_plus_32k`` and
       ``sync_50ppm_minus_32k`` (full suite)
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
     - ``chest_full_rate`` (unit); ``t2_pp_change_1k`` and ``hold_drop_1k`` run Dy = 4
       non-causal at the top level
   * - R11
     - At 1K, a 32K job of another channel delays CIR job m past the unload of
       symbol m + 5, which overwrites pilot history that CIR m needs.
     - medium
     - Folded into the general rule of R12: a data job starts only when its
       unload overwrites nothing that a waiting symbol or CIR job needs.
     - ``chest_stall_dy2`` covers the general rule; ``chest_cir_late`` holds
       every CIR job for 100,000 cycles while Dy 4 symbols keep coming and
       checks the columns of every job; ``t2_chan4_mixed_32k`` (full suite)
       runs the case at the top level, not run to its end yet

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
     - ``chest_drop``, ``chest_restart`` (unit); ``hold_drop_1k`` (Dy = 4, both ports
       held for half a frame at lock)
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
     - ``gi_win`` (missed P1 in a T2 slot and in a FEF slot, unit); ``fef_1k``,
       ``fef_miss_1k`` (a blanked FEF P1 and a blanked T2 P1 after a FEF)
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
     - ``ctl_sequence`` (unit); ``loss_return_1k``, ``loss_return_reset_1k``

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

5 Review of the Table Window and Captures
=========================================

The change that added the post-FFT table window, the wider ``CFG_NP2`` and the
impulse-response and constellation captures was reviewed in the same way,
from the requirements and the changed specification only. Its findings are
listed below with their fix and the test that covers each.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - W1
     - A 32K T2 signal with PP7 in extended carrier mode. The window loads
       carrier flags before L1 gives the pilot pattern and carrier mode, and
       ``TBL_CFLAG`` writes are refused from then on, so the locked frame is
       classified with the wrong CP and reserved-tone sets.
     - high
     - Not fixed. Banking the table doubles its three copies (the
       classifiers of ``bol_chest`` and ``bol_cell`` and the CP map of
       ``bol_trk``), 294,912 bits more a channel at 32K, and changes all
       three readers. The limit is stated in the register specification
       (section 5.2) and listed as a known issue with the proposed fix.
     - none yet
   * - W2
     - A commit in IDLE loads at the restart and leaves the older bank busy,
       or a restart in GI keeps ``ctl_acq`` high, so no bank is ever freed
       and the window commit never loads (WAIT_CFG hangs).
     - high
     - In acquisition the non-current bank is freed once the channel is
       drained, from a restart until ``ctl_cfg_wait`` rises and while it is
       high. A rising edge of ``ctl_acq`` alone no longer frees it.
     - ``csr_regs`` (release after the drain, commit made while stopped,
       restart with ``ctl_acq`` high); ``formal_csr_banks`` proves that no
       bank in use changes under the new rule
   * - W3
     - An output port held across a loss of lock, or three waiting 32K
       symbols at the minimum equalization rate, keeps older symbols
       downstream when the window opens, so a flag write lands between the
       two classifier reads of one carrier.
     - high
     - The window opens only when the channel is drained, read from
       ``dat_room`` and the estimator and equalizer output handshakes.
     - ``csr_regs`` (window held closed while older symbols remain); no
       top-level test with a held port yet
   * - W4
     - The register specification and the unit document defined the window
       differently for a commit outstanding when the wait began and for a
       ``C_COMMIT`` write of 0.
     - medium
     - One definition in the register specification (section 5.2), used by
       the RTL. A write of 0 commits nothing and leaves the window unchanged.
     - ``csr_regs`` (commit outstanding at the rise, late load, write of 0)
   * - W5
     - A second decoded P1 of another size in WAIT_CFG: the window follows the
       first P1 and ``bol_gi`` the last, so the windows and ``JT_NOUT``
       disagree and the acquisition times out.
     - medium
     - S1 and S2 are latched on leaving P1_SEARCH. A T2 P1 of another S1 or
       S2 restarts the acquisition in every state from P1_OFFSET on, and a
       FEF P1 never changes the size. A load in P1_OFFSET is kept.
     - ``ctl_sequence``; no top-level test yet
   * - W6
     - The register specification both allowed and refused a window write to
       a Wiener bank that an active bank selects.
     - low
     - Every Wiener bank may be written in the window, because the channel
       is drained. Outside it the in-use rule applies.
     - ``csr_regs`` (every bank written in the window)
   * - W7
     - A byte-0 write to ``G_CON_CTRL`` in the cycle after the first carrier
       fell between the stated rows, and a write in the beat's own cycle
       started a capture on the beat of the old channel.
     - low
     - A byte-0 write in the beat's cycle or the next cancels the start, and
       ``G_CON_K0`` is taken at the start. The outcome rows give both cycles.
     - ``csr_regs`` (writes at -1, 0 and +1 cycles, K0 while running)
   * - W8
     - 256 continuous captures between two status reads leave SEQ unchanged,
       so words of two captures pass the stated check.
     - low
     - Status bit 4 (OVW) is set by every start and cleared by a status read.
     - ``csr_regs`` (256 captures between two reads)
   * - W9
     - The CIR word-to-tap mapping held only for jobs unloaded from bin 0.
     - low
     - Word n is tap ``(JT_BIN0 + n) mod 2^JT_LOG2``, and the estimator
       issues CIR jobs with ``JT_BIN0`` 0, so word n is tap n.
     - ``csr_regs`` (every CIR job carries a random ``JT_BIN0``)

6 Review of the P1 Detector Change
==================================

The change that added the area trigger, the phasor-sum fractional offset and
the second-order S1/S2 products was reviewed from the requirements and the
specification alone. Each case was then checked against the RTL and the
float receiver before it was acted on. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - After reset or a clear the area sum would subtract history words not
       written since, sit off for good and hold the area condition true.
     - high
     - The RTL already cleared the sum at reset, clear and report and
       subtracted only once 256 groups were in, but the specification did not
       say so. It now does, and the checker compares the sum, its fill count
       and the guard count with a shadow of the groups written since the
       clear. A copy of the RTL without the fill gate fails that check.
     - ``p1_reset_noise``, the checker in every P1 test
   * - D2
     - An area trigger late in a split peak leaves the first part out of
       ``F``. Float-model runs with a 0 dB echo at 512 samples and -1 dB SNR
       confirmed area triggers after ``m0 + 3,100`` and triggers with an
       empty ``F``, whose fraction is then zero.
     - medium
     - Not fixed. Collecting 2,048 samples after an area trigger lost P1s
       with a CW on an unused carrier, where the area condition holds well
       ahead of the peak. Adding the samples ahead of the trigger to ``F``
       gave no more frames at 0 dB SNR in the float model. The behaviour is
       stated in the specification.
     - none yet
   * - D3
     - A 0 dB echo at 1,024 samples gives the C-A product a copy of the A-B
       product turned by the echo phase, which biases ``F``.
     - high
     - Confirmed, and worse than the review expected: 59 of 100 frames found
       (float model 58) against 95, with integer offsets one or two spacings
       off. No fix inside the detector is known. Listed as a known issue.
     - ``p1_sfn_1024`` (fails, 77 of 100 with part A taken at the region
       start)
   * - D4
     - Noise alone meets the area condition about once in 10 million samples,
       and every such event costs a transform and a failed decode.
     - medium
     - The area condition also needs one group of the window at or above 3/4
       of the threshold. The float model with the unit's rules gave 14
       detections in 99.8 million noise samples without the guard and none
       with it. The noise tests now require zero detections.
     - ``p1_noise``, ``p1_noise_model``, ``p1_noise_long`` (full suite)
   * - D5
     - The P1 decision budget of the guard-interval gate assumed a trigger
       1,707 samples after the P1 start, and its decode row was stale.
     - medium
     - The latest trigger is bounded (area trigger at most 3,075 samples
       after the last path), the rows are updated to ``D + 6,178`` and 1,758
       samples and the margin is ``256 - D``. The deadline stays at 10,240
       samples because a longer one would skip the first held window of an 8K
       build after a missed gate. A decode after its gate has closed is held
       to the next gate and dropped there.
     - none yet
   * - D6
     - An offset of plus or minus 64 spacings with a fraction near one half
       wraps to a residual of 65, outside the search.
     - medium
     - The search runs over -65 to 65, two more passes (784 cycles), and the
       range is stated as plus or minus 64 of integer part with any fraction.
     - ``p1_edge_pos``, ``p1_edge_neg``, ``p1_tie``
   * - D7
     - The interface text gave the area rule as a mean metric, the unit sums
       group maxima, and the model took the mean of every sample.
     - low
     - The exact rule is stated at the interface and in the acquisition
       sequence, and the model forms it from group maxima as the unit does.
     - float model lines of every P1 test; no bit-exact trigger comparison yet
   * - D8
     - The stretch boundaries of the second-order products could be read in
       two ways.
     - low
     - The items that take each product are listed. The RTL and the model
       already used the same items.
     - found counts against the model; no gap-sum comparison yet
   * - D9
     - The history RAM port priority, the scan start, the slot of the phasor
       products, the area sum seen at a sample and two widths were unstated.
     - low
     - Stated: the scan and the group traffic never overlap and the scan
       starts at the oldest entry, the phasor path has its own logic, the
       condition sees 256 complete groups, a gap sum is shifted by 8 and
       saturated to 16 bits, and the metric has 35 bits.
     - ``a_hist_port`` and ``a_scan_word`` in every P1 test

7 Review of the Noise Factors
=============================

The change that corrects the noise variance from the continual pilots by
per-bank noise factors carried in ``TBL_WIENER`` words, and defines CSI, was
reviewed from the requirements and the changed specification only. Its
findings are listed below with their fix and the test that covers each.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 31 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - N1
     - Wiener banks 0 to 7 loaded in the acquisition window while the reset
       configuration names banks 0 and 1: the register block accepts, but the
       estimator and the equalizer applied their own in-use rule and dropped
       the coefficients and factors with an acknowledge. A running write to
       bank ``CFG_WBANK + 1`` was let through by the register rule, which
       omitted the P2 bank.
     - high
     - The in-use rule (``CFG_WBANK`` and ``(CFG_WBANK + 1) mod 8`` of both
       active banks and the pending copy) and the window are written once in
       the register specification (section 5.2) and applied only by the
       register block, which refuses with ``pslverr``. ``bol_chest`` performs
       every access that reaches it and strobes ``chest_wiener_wr``, on which
       ``bol_eq`` takes the factor in the same cycle. The sign table had the
       same owner check and lost it too.
     - ``eq_*`` (factors of banks in use taken on the strobe with
       ``CTL_RUN`` set, a request without the strobe ignored),
       ``chest_wiener`` (writes to a bank in use and to the sign table with
       ``CTL_RUN`` set, one strobe a write); no top-level test of a
       window load yet
   * - N2
     - The standard has no continual pilots in P2 and frame-closing
       symbols, but the classifier marks CP carriers in every symbol type, so
       a standard table set takes L1 cells as noise samples.
     - high
     - Not fixed. The classifier and the acquisition noise source are
       outside this change. Stated in the equalizer specification (section
       8) and listed as a known issue.
     - none yet
   * - N3
     - After a restart the estimate rested on one squared residual, so the
       CSI of the first symbols spread by several dB and the stated 0.44 dB
       did not hold. No indication told a missing estimate from a high SNR.
     - medium
     - The n-th pilot after a restart updates with gain
       ``2^-min(ceil(log2 n), CTL_NVSH)``. A symbol with no estimate reads a
       variance exponent of -128 in ``eq_stat``. The accuracy is stated as a
       5 to 95 % range over seeds, and the CSI limit of the Wiener tests
       applies to the mean over 20 seeds of the float receiver. The cell tag
       carries no valid bit.
     - ``eq_csi_wiener_8k``, ``eq_csi_wiener_8k_first``,
       ``eq_csi_wiener_1k``, ``eq_csi_wiener_b3_rand``, the -128 mark in
       every ``eq_*`` test
   * - N4
     - The factors are computed for the non-causal filter, so causal mode
       leaves CSI about 1.15 dB high, and in T2 the causal filter never
       reaches its steady state within a frame.
     - medium
     - Not fixed. No causal factor is defined. Stated in the equalizer
       specification (section 8).
     - none yet
   * - N5
     - The factor depends on the pilot amplitudes, ``Dy`` and the time
       filter of the configuration but is stored per Wiener bank, so the
       standard's 8K amplitudes leave CSI about 2.7 dB high.
     - medium
     - Not fixed. Stated in the equalizer specification (section 8).
     - none yet
   * - N6
     - ``G_mean`` averages over every phase, but the DVB-T 2K and 8K
       continual pilots all lie at phase 0 of a ``Dx`` 3 column, which moves
       CSI by about 0.5 dB.
     - medium
     - Not fixed. Stated in the equalizer specification (section 8).
     - none yet
   * - N7
     - In MISO a continual pilot on an odd column is received as
       ``(H1 - H2) ref`` but its residual uses ``ce_h``, so CSI lies near
       0 dB at any SNR.
     - medium
     - Not fixed. The MISO channel of a continual pilot and its factor are
       undefined. Stated in the equalizer specification (section 8).
     - none yet
   * - N8
     - Word ``b * 256`` read back sign-extended and written again sets a
       factor of 0x0000 or 0xFFFF, and values above 1.0 were taken as
       written.
     - medium
     - A factor above 1.0 is taken as 1.0 and only the two designated words
       carry one. A zero factor is taken as written, and the factor cannot be
       read back; both are stated in the equalizer specification (sections
       3.6 and 8).
     - ``eq_factor_clamp`` (0xFFFF acts as 1.0); no test of a
       read-and-restore
   * - N9
     - The first-frame P2 MER lies 3.2 to 3.5 dB below the float receiver,
       and only 0.45 dB is attributed. The two noise-gain figures do not fit the P2
       factors with one amplitude ratio.
     - high
     - Not fixed. Needs a per-stage comparison with the float receiver on
       the same acquisition timeline. Stated in the equalizer specification
       (section 8).
     - none yet
   * - N10
     - The interface states that the mean CSI matches the mean per-cell SNR,
       which fails by up to 1.5 dB with a 0 dB echo at 32 samples. CSI is
       neither the channel SNR nor the post-equalization SNR under echoes.
     - medium
     - The equalizer specification (section 8) states the bias and the
       meaning. The interface specification is not changed here.
     - none yet
   * - N11
     - CSI saturates at 36.1 dB, below the 40 dB MER of the noiseless case,
       and about 0.3 dB low in the mean with a 0 dB echo at 34 dB.
     - medium
     - Not fixed. Stated as a measurement limit in the equalizer
       specification (section 8).
     - none yet
   * - N12
     - The port list omitted ``CFG_LDATA``, the DVB-T acquisition case was
       unstated, and ``CFG_WBANK + 1`` had no "modulo 8".
     - low
     - The port list, the DVB-T case and ``(CFG_WBANK + 1) mod 8`` are
       written into the equalizer, estimator and register specifications.
     - none (documents only)
   * - N13
     - The factor's rounding error was given as relative 2^-16, the test
       named as its measure differed between two documents, and the
       residual rounding is no longer measured against an unrounded model.
     - low
     - Absolute 2^-16 (relative 2^-14.8 at the smallest factor), one test
       name in both documents. The residual rounding stays modelled and is
       stated as not measured.
     - ``eq_csi_wiener_8k``
   * - N14
     - A restart frees the non-current bank while old symbols may still be
       in flight, and an acquisition commit can then load it, so those
       symbols take the new bank's factor.
     - low
     - Not fixed. Stated in the equalizer specification (section 8).
     - none yet
   * - U1
     - A Wiener write and a bank load in one access: the equalizer and the
       estimator evaluated the in-use rule in different cycles.
     - medium
     - Decided once by the register block in the first access cycle. The
       load only copies the pending copy, which the rule includes.
     - ``eq_*`` and ``chest_wiener`` (strobe only); no test of the meeting
   * - U2
     - Broadcast Wiener write: the equalizer kept evaluating after the
       estimator of its channel had decided.
     - medium
     - The equalizer takes the factor on its own channel's strobe only.
     - none yet
   * - U3
     - Core reset during a Wiener write could leave the factor written and
       the coefficient not.
     - medium
     - Both are written in one cycle, so both or neither. Neither is reset.
     - none yet
   * - U4
     - A Wiener write on a stopped channel with symbols still in flight.
     - low
     - Performed. The coefficients change at once, the factor from the next
       symbol. Stated in the register specification (section 6).
     - none yet

8 Review of the ADC Loop and Budget Change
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
     - ``t2_mer_noiseless_1k`` (fails, known issue) and ``t2_mer_echo_1k``
       at 1K; no test at 32K yet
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

9 Review of the Tracking, SFN Timing and Accuracy Change
========================================================

The change that skips acquisition windows starting before the P1 offset load,
adds the sampling pull-in and the FEF phase, moved the P1 timing and the
window placement to the first path, and specified the centre-carrier
correction was reviewed from the requirements and the changed specification
alone. The window placement and pilot-turn part of that change was withdrawn
afterwards, because it cost ``t2_mer_echo_1k`` 0.5 dB (P2) and 0.8 dB (data)
of the block's own MER, and the P1 change was replaced by decoding part A from
the start of the detection region while the frame timing stays at its centre.
The findings are listed below with their state after that.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - S1
     - 1K, guard 128, 0 dB echo at 120 or 144 samples. No impulse response is
       taken in acquisition, so the P2 interpolation stays centred on
       ``CTL_WADV`` and the echo falls outside the P2 bank. L1 is never
       decoded and lock is not reached.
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
       (fails, known issue)
   * - S2
     - 1K, Dx 6, guard 1/8, echo at 120 samples. The impulse response spans
       170.7 samples and taps from 3/4 of the job on are read as pre-echoes,
       so the echo is taken for a pre-echo and the window moves 50 samples
       early.
     - high
     - Fixed. Taps are read within half a job either side of the centre
       tap of ``CTL_WADV`` and the window places the midpoint of the first
       and last path at ``CTL_WADV`` (tracking specification, section 3.8),
       so the echo at 120 samples is read as a late path.
     - ``trk_win_1k``, ``trk_win_8k_vl``; ``echo_inside_guard_1k`` (window
       check passes, lock kept)
   * - S3
     - ``CFG_FEFINT`` 3, lock reached with no FEF P1 decoded, the next FEF
       P1 missed. The FEF part is released as T2 data.
     - high
     - Fixed for data cells. The FEF phase is learned in acquisition, and
       lock now waits for a FEF P1 decoded since the restart whenever
       ``CFG_FEFINT`` is non-zero (control unit specification, section 5).
       Before lock the flywheel still guesses the phase (see W1).
     - ``fef_miss_1k``, ``ctl_sequence``; ``fef_phase_unknown_1k`` (full
       suite, passes)
   * - S4
     - 50 ppm needs more than 2^31 steps on ``trk_tim``, and one 1K carrier
       needs 1.05e11 steps on ``trk_frq``, past a 32-bit port.
     - high
     - Documentation fault. The RTL carries both corrections on 48 bits,
       and the port tables of the tracking and resampler specifications now
       say so.
     - ``sync_50ppm_plus_1k`` and ``sync_50ppm_minus_1k`` (timing step -49.0
       and +46.5 ppm)
   * - S5
     - 32K, 0 dB echo at 4,112 samples. The echo P1 is as strong as the main
       one and is detected again, so P2 windows are issued twice in
       acquisition and a second P1 may land in a gate at lock.
     - high
     - Fixed. A decoded P1 that starts less than ``N + N_G`` samples after
       the previous decoded P1 is dropped in acquisition and at lock
       (guard-interval specification, section 4.2).
     - ``gi_second_p1_in_gate`` (full suite, passes);
       ``echo_past_guard_32k`` (full suite, fails before any gate: the P1
       and the guard are found too seldom to reach lock, known issue)
   * - S6
     - The centre-carrier correction formed ``H_c`` from unturned columns
       with real cubic weights, which gives 0.52 of the channel for a path at
       32 samples, and averaged the residual after the CPE turn.
     - medium
     - Specification corrected (architecture section 6.4): columns turned to
       the delay centre, an average without the CPE turn. Built with fixed
       twelve-point Lagrange weights in place of a Wiener row without the
       centre column, which the host does not load.
     - ``chest_line_dx3_dy4``, ``chest_line_miso`` (full suite);
       ``t2_mer_noiseless_1k``
   * - S7
     - The margin ``N_G - S`` had no tolerance and both divisions truncated
       toward the interference side.
     - medium
     - Fixed by the midpoint rule. The window leaves ``(N_G - s) / 2``
       at both ends of a span ``s`` up to the guard, the midpoint is rounded
       half away from zero, and the main-lobe width of the paths widens the
       measured span equally at both ends, so an error of the estimate
       costs both ends the same margin.
     - ``trk_win_1k``; ``echo_inside_guard_1k`` (window check passes)
   * - S8
     - The collapse hold-off of acquisition is counted in core cycles, so at
       1.845 MS/s it lasts 2,418 samples and runs out before a FEF P1 is
       decoded.
     - medium
     - Fixed. The hold-off counts 16,384 elementary-rate samples on
       ``smp_take`` (control unit specification, section 4).
     - ``ctl_sequence`` (one sample every three cycles); ``fef_acq_1m7_1k``
       (full suite, not completed)
   * - S9
     - ``bol_chest`` took the delay centre from the last window request, not
       from the window of the symbol being equalized.
     - medium
     - No longer applies: the turn by the path centre was withdrawn, and the
       pilots are turned by ``CTL_WADV``.
     - none needed
   * - S10
     - A CW level of 6 dB below the signal was written into the
       specification from a test result, and ``cw_p1_band_1k`` was moved to
       it.
     - medium
     - The level was removed and ``cw_p1_band_1k`` is back at signal power.
       ``cw_p1_band_m6_1k`` at -6 dB stands beside it. No erasure of the
       carriers next to a tone is built.
     - ``cw_p1_band_1k`` (fails, known issue), ``cw_p1_band_m6_1k`` (passes)
   * - S11
     - The accuracy budget gave front-end and resampler rests that its own
       table contradicts, two figures for one image measurement, and 26 dB
       for a line that lies about 4 dB above one 32K carrier.
     - low
     - Each figure corrected once from its test.
     - document check; ``t2_mer_noiseless_*`` with the taps

10 Review of the MISO and DVB-T Change
======================================

The change that brought MISO into the channel estimator (the split of the two
transmitters' pilots by column class, the impulse response and delay spread of
a MISO symbol, the switch between SISO and MISO) and DVB-T acquisition (the
guard decision by anchored runs, the scattered-pilot phase detector and the
frame alignment by ``C_TALIGN``) was reviewed from the requirements and the
changed specification alone. The band-edge rule, the tap geometry of the two
classes, the Alamouti formulas, the unpaired last cell, the widths of the
halved difference and the ``C_TALIGN`` fields were recomputed and found
consistent. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - V1
     - 1K, Dx 3, second transmitter at 92 samples. Zeroing the odd columns of
       a MISO impulse response puts a copy of every path half a job later,
       so the copy at tap 394 is read as a pre-echo and the window moves 110
       samples early, then further.
     - high
     - Built: one impulse-response job per pilot class at spacing 2 Dx,
       converted at that spacing by ``bol_trk``, pre-echoes from 3/4 of the
       class job, first path over both jobs (architecture section 6.5).
     - ``chest_miso_*`` (both jobs against the unit model);
       ``trk_win_miso_1k`` (passes) and ``miso_late_tx2_1k`` (fails, the
       window ends at -108 samples against -42, see the known issues) in
       the full suite
   * - V2
     - Both transmitters at one delay in antiphase. The even columns hold
       ``H1 + H2 = 0``, so the impulse response is noise and the delay-spread
       ratio is 0/0.
     - high
     - The delay spread correlates each column with the previous column of
       its own class and adds both classes (built). The impulse response per
       class of V1 is built, and the first path is taken over both classes.
     - delay spread: ``chest_miso_*`` against the unit model; impulse
       response: ``trk_win_miso_1k`` (equal paths in antiphase, full suite)
   * - V3
     - The run of twelve hits needs 13 symbol periods, 2.6 frames of the
       testbench's 32K frame, so the first data cell comes in frame 4 or 5,
       against three frames after the first P1.
     - high
     - Not fixed. The run length stays twelve; at 8K the first data cell
       comes four frames after the first P1.
     - ``t2_awgn_8k`` (prints the frame count, passes); ``sync_50ppm_plus_32k``
       in the full suite, not run
   * - V4
     - A 0 dB echo near N/12 samples makes the ripple of ``|H|^2`` repeat
       with the 12-carrier period of the pilot classes, so the class votes
       never agree four times in a row.
     - high
     - Each class sum is divided by the same class sum of the previous
       symbol before the vote.
     - ``gi_spphase_echo`` and its Verilator run (8K at 682 samples, 2K at
       170, four echo phases, decided within 4 to 7 symbols)
   * - V5
     - A pilot-phase correction still in the pipeline when a ``C_TALIGN``
       write lands leaves the frame two symbols off for good.
     - medium
     - A write that names a symbol before the last non-zero correction is
       refused (status bit 13).
     - ``gi_align`` (slip case)
   * - V6
     - A second ``C_TALIGN`` that moves the position backwards repeats
       symbol tags.
     - medium
     - A write that disagrees ends the frame at the next symbol, which starts
       an unlocked partial frame with a new frame number and the
       discontinuity flag.
     - ``gi_align`` (moves of -5 and +7)
   * - V7
     - At 2K the P1 carry window meets the run tolerance, so a wrong guard of
       19/128 scores a hit every period.
     - medium
     - A carry is confirmed by the channel's last P1 detection, at most one
       waits in a run, and an unconfirmed carry ends the run after 8,192
       samples.
     - ``gi_metric_t2_echo_248_2k_seed1`` to ``seed8`` (seeds 6 and 8 fail
       for another reason, known issues), ``gi_metric_t2_p1_carry``,
       ``gi_metric_t2_p1_undetected``
   * - V8
     - A change of S1 between SISO and MISO restarts acquisition by the
       control rule, against the switch at a frame start of section 6.5.
     - medium
     - A change of S1 between T2_SISO and T2_MISO with the same S2 is not a
       restart; the configuration bank carries the mode.
     - ``ctl_sequence``; ``miso_switch_1k`` (passes)
   * - V9
     - A ``C_TALIGN`` request still waiting at a restart is applied to the
       new acquisition.
     - medium
     - A restart drops the waiting request and sets the refused bit.
     - ``gi_align`` (restart case)
   * - V10
     - The MISO tag is set on the unpaired last cell, which was equalized
       alone.
     - low
     - The tag is defined as the symbol's bank having ``CFG_MISO`` set, and
       a cell equalized alone keeps it (interface section 3.2).
     - ``miso_l1_1k`` scoreboard tag check (the test fails for another
       reason, known issues)

11 Review of the Window, Centre-Carrier, Restart and FEF Change
===============================================================

The change that places the window with the midpoint of the first and last
path, builds the centre-carrier correction, takes the MISO impulse response
per pilot class, drops the cells of an older generation at a restart, counts
the collapse hold-off in samples, waits for a FEF P1 before lock and changes
the equalizer's first-symbol CSI and MER period was reviewed from the
requirements and the changed specification alone. The findings are listed
below with their state.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - W1
     - ``CFG_FEFINT`` 3 with the first FEF P1 after the configuration load
       missed. The T2 P1 that follows falls outside its gate, a later FEF P1
       decoded outside a gate counts as knowing the phase, and lock is declared
       with the flywheel out of step, so cells of misplaced windows leave as
       data.
     - high
     - Fixed. ``bol_gi`` confirms the phase only when a gate takes a decoded
       FEF P1 (``gi_fef_ok``), and until then a gate that closes with no
       decision releases no window and waits for the next decoded T2 P1.
       ``bol_ctl`` locks only with ``gi_fef_ok`` high (guard-interval unit,
       section 4.6; control unit, section 5). This fix has not had its own
       review.
     - ``gi_win_fef``, ``ctl_acq_bounds``, ``ctl_sequence``; no top-level test
       of this case (``fef_phase_unknown_miss_1k`` proposed)
   * - W2
     - The wait for a FEF P1 before lock can outlast the largest
       ``CTL_TOUT_LOCK`` (10.7 s) at FEF intervals of 43 frames or more, and a
       FEF part longer than the 16,384-sample hold-off with its FEF P1 missed
       restarts a channel whose signal stayed.
     - medium
     - Fixed. Each frame start refused for the phase restarts
       ``CTL_TOUT_LOCK``, and the wait has its own bound of ``2 CFG_FEFINT +
       3`` frame starts. In T2 acquisition a collapse is a loss only 16,384
       samples past a decoded T2 P1, or after 2^23 samples, and a gate that
       released no window clears the hold-off (control unit, sections 4 and
       5). This fix has not had its own review.
     - ``ctl_acq_bounds``, ``gi_win_fef``; no top-level test of either case
       (``fef_long_interval_1k``, ``fef_long_miss_1k`` proposed)
   * - W3
     - The loss table of the control unit still gave the hold-off as 2^19
       cycles, against its own text and the architecture.
     - medium
     - Fixed in the control unit specification, section 4 (16,384 samples
       counted on ``smp_take``).
     - ``ctl_sequence``; ``fef_acq_1m7_1k`` (full suite, not completed)
   * - W4
     - 1K, guard 1/8, ``CTL_WADV`` 64, Dx 6, a -6 dB echo at 115 samples with
       the first job's timing on the main path. The echo is read folded, the
       midpoint moves the window 28 samples early, and the next midpoint falls
       in the dead band, so the echo stays 79 samples past the guard.
     - high
     - Not fixed. Choosing between the two readings of a folded pair on the
       first job after acquisition, or rejecting a result that leaves a path
       outside the guard, was proposed.
     - none yet (``trk_win_wrap_1k``, ``echo_inside_guard_m6_1k`` proposed)
   * - W5
     - The verification plan had the firmware stand-in set ``C_WIN`` to a
       quarter of the guard, against the architecture's half.
     - high
     - Fixed. The stand-in and the plan set half the guard (verification plan,
       sections 2.6 and 6).
     - every T2 and DVB-T top-level test
   * - W6
     - The float receiver's window was given by two contradictory rules
       (midpoint, and a quarter of the guard early from the first path).
     - medium
     - Fixed. One rule stands, the midpoint placed per frame from that frame's
       first P2 symbol.
     - ``t2_mer_echo_1k``, ``sfn_pre_echo_1k``
   * - W7
     - Architecture section 6.5 kept the old MISO window rule (pre-echoes from
       ``3 M2 / 4``, window ``CTL_WADV`` ahead of the first path), which puts a
       second transmitter 92 samples late at 1K, Dx 3 in the pre-echo region.
     - high
     - Specification corrected: section 6.5 applies the midpoint rule at ``2
       Dx`` and ``M2``. The stale text of the channel estimator specification,
       section 8, is removed.
     - ``trk_win_miso_1k`` (full suite); ``miso_late_tx2_1k`` (full suite,
       fails, known issues)
   * - W8
     - For a MISO pair the last path and the centre tap were not defined. With
       paths in antiphase in one class the latest tap of the pair was taken
       from one job only.
     - medium
     - Fixed. ``bol_trk_win`` keeps the earliest and latest tap of each level
       over both jobs and takes the centre tap with ``2 Dx`` and ``M2``.
     - ``trk_win_miso_1k`` (full suite, passes)
   * - W9
     - DVB-T 2K, guard 1/4, echo at 461 samples, or T2 1K echo at 120 samples.
       The twelve-point Lagrange interpolation of the centre carrier has an
       error near 0 dB for a path beyond about ``N / (3 S)`` samples after the
       window advance, so the average converges to a bias up to about 1.15
       ``|H_c|``.
     - high
     - Not fixed. No inhibit and no measurement from data cells is built. The
       channel estimator specification, section 3.12, gives the affected
       channels (computed) and requires ``CTL_CCEN`` low when a path lies more
       than ``N / (3 S)`` samples after the window advance. Listed in the known
       issues.
     - none yet (``dvbt_echo_guard_2k`` proposed)
   * - W10
     - A restart while a P2 or closing symbol is in the data delay. The old
       symbol is measured after the clear and reloads the average, which is
       then subtracted in acquisition.
     - medium
     - Fixed. A symbol is measured only when its generation is the current one
       at the start of its pass and no restart or low enable falls before the
       update, and the subtraction acts only on banks with ``CFG_LDATA``
       non-zero.
     - ``chest_line_restart`` (full suite, passes; a deliberate test bug that
       measures every generation fails it by 337 LSB)
   * - W11
     - An integer carrier correction or pull-in after the centre-carrier
       average has started (``ctl_cp_en`` is high in LOCK). No clear follows,
       and at 32K a stale average stays for about 18 frames.
     - medium
     - Not fixed. The clear needs a pulse from ``bol_trk``. The limit is stated
       (40 dB decay in 35 measurements at ``CTL_CCSH`` 3, 18 frames at 32K),
       with writing ``CTL_CCEN`` low for one symbol as the firmware's clear.
     - none yet (``cfo_step_lock_32k`` proposed)
   * - W12
     - The gear of the centre-carrier average (1, 1/2, 1/4 and on) does not
       give a running mean: weights 0.328, 0.328, 0.219 and 0.125 after four
       measurements with ``CTL_CCSH`` 3.
     - low
     - Fixed. The gear rises when the measurement count reaches ``2^g``, and
       the specification gives the resulting weights. The float receiver
       follows the same rule.
     - ``chest_line_dx3_dy4``, ``chest_line_miso`` (full suite);
       ``chest_line_gear`` not written
   * - W13
     - Clearing ``CTL_CCEN`` does not give at once the output of a build
       without the correction, because up to four symbols already corrected are
       still unloaded.
     - low
     - Fixed by stating the transient. ``CTL_CCEN`` is taken per symbol at its
       first unload beat, and symbols already in the data delay keep their
       correction.
     - none (``chest_line_toggle`` not written)
   * - W14
     - ``CFG_FEFINT`` 3. While the channel waits in WAIT_L1 for the FEF phase,
       symbols of a bank with ``CFG_LDATA`` non-zero are counted in the MER
       period but never delivered.
     - medium
     - Not fixed. Counting only symbols whose cells can leave (``ctl_out_en``
       high) was proposed.
     - none yet (``mer_carrier_fef_1k`` proposed)
   * - W15
     - 8K with the L1 port held until ``EV_L1_READY``. The P2 symbols windowed
       before the fractional step (15.2 to 15.4 dB) can be the first cells
       firmware receives, and nothing marks them.
     - medium
     - Not fixed. Keeping the ring-back P2 symbols off the L1 port needs a
       change to ``bol_gi`` or ``bol_cell``. Listed in the known issues.
     - none yet (``t2_l1_backpressure_8k`` proposed)
   * - W16
     - The centre-carrier subtraction adds a compare, a 17-bit subtraction and
       a multiplexer ahead of ``bol_chest_unload``, whose input path already
       misses the clock after layout.
     - medium
     - Fixed. The unload bus passes one register with the restart and
       generation, the correction is held per job, and the average update is
       four stages. ``make synth-unit UNIT=chest`` shows no negative path from
       the bus. Layout was not repeated.
     - ``chest_*`` list; ``make synth-unit UNIT=chest``
   * - W17
     - Four ``csr_restart`` writes within about 1,000 cycles while old 32K
       symbols drain for about 84,000 cycles. The 2-bit generation wraps and
       old cells pass as current.
     - low
     - Not fixed. A wider generation is a shared localparam change. Listed in
       the known issues.
     - none yet (``cell_restart_burst`` proposed)
   * - W18
     - MISO with a Dx of 32 gives a spacing of 64, which the six-bit spacing
       wraps to 0.
     - low
     - Not fixed. No T2 pilot pattern has a Dx above 24, so the case needs a
       configuration outside the standard, which the registers accept.
     - none yet (``trk_win_miso_dx32`` proposed)
   * - W19
     - The known issues, the channel estimator specification (two rows for
       ``chest_switch_dy1``, MISO jobs called not built) and the fixed-point
       account contradicted the change.
     - low
     - Fixed in the documents.
     - document check
