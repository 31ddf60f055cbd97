==============================
Bolero-DEMOD Known Issues
==============================

1 Failing Tests
===============

The tests below fail and stay in the suite. ``dv/known_issues.txt`` names
them, so ``make test`` runs them and reports them apart without failing.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``t2_mer_noiseless_1k``
     - Noiseless data MER 31.6 dB (P2 27.1 dB) against the 40 dB target. Data
       carriers 419 to 433 reach 14.5 dB and the others 40.6 dB, because the
       DC loop takes in the signal's own DC line and the Wiener interpolation
       spreads the damaged centre pilot to the carriers near the centre.
   * - ``t2_mer_noiseless_2k``
     - Noiseless data MER 31.6 dB against the 40 dB target, the centre
       carriers no worse than the rest. Cause not found.
   * - ``t2_mer_noiseless_4k``
     - Noiseless data MER 27.9 dB against the 40 dB target, the centre
       carriers no worse than the rest. Cause not found.
   * - ``t2_mer_noiseless_8k``
     - Noiseless data MER 35.1 dB against the 40 dB target (centre carriers
       13.2 dB, the others 36.9 dB).
   * - ``t2_chan2_1k``
     - Channel 1 at 0.3 carrier spacings of offset: P2 symbols of the frame
       whose P1 loads the offset leave uncorrelated, L1 is refused and
       channel 1 does not lock before the watchdog.
   * - ``p1_sfn_512_sweep``
     - A 0 dB echo at 512 samples splits the P1 peak. 91 of 100 found over
       seeds 11 to 14 against 95 (float model 90).
   * - ``p1_sfn_1024``
     - A 0 dB echo at 1,024 samples puts the coarse timing 512 samples late
       and biases the fraction. 60 of 100 found against 95 (float model 59).
   * - ``eq_csi_wiener_b3_rand``
     - Mean CSI of the RTL's own seed 0.35 dB from the true SNR against 0.3
       dB. The float receiver's mean over 20 seeds is -0.12 dB, so the miss
       is the spread of one draw of the estimate.
   * - ``p1_sfn_top_2k``
     - On the 0 dB SFN channel at 2K the float receiver finds no P1 and the
       block's data cells are wrong once the window moves. The 300-sample
       spread exceeds the Wiener span around the window advance.
   * - ``sfn_pre_echo_1k``
     - 0 dB pre-echo inside the guard: P2 and data MER 0.91 and 0.71 dB below
       the float receiver against 0.2 dB. Turning the pilots by the window
       advance leaves the spread at the edge of the Wiener span.
   * - ``echo_inside_guard_1k``
     - No lock with a 0 dB echo just inside the guard. The float receiver
       finds the wrong guard.
   * - ``echo_past_guard_1k``
     - No lock with a 0 dB echo just past the guard. The specification states
       no figure for this case.
   * - ``p1_edge_hi_plus_1k``
     - P2 symbols of the frame whose P1 loads a carrier offset near +64 P1
       spacings leave uncorrelated on the L1 port.
   * - ``p1_edge_hi_minus_1k``
     - P2 symbols of the frame whose P1 loads a carrier offset near -64 P1
       spacings leave uncorrelated on the L1 port.
   * - ``p1_edge_lo_plus_1k``
     - P2 symbols of the frame whose P1 loads a large carrier offset leave
       uncorrelated on the L1 port.
   * - ``p1_edge_lo_minus_1k``
     - P2 symbols of the frame whose P1 loads a large carrier offset leave
       uncorrelated on the L1 port.
   * - ``cw_p1_band_1k``
     - No lock with a CW at signal power in the P1 band. The float receiver's
       P1 detector finds no P1 either, and the specification gives no CW
       level for data reception.
   * - ``sync_50ppm_plus_1k``
     - Data MER 0.97 dB below the genie receiver against 0.5 dB. The timing
       step stays at nominal and the window follows the drift. First-frame P2
       symbols uncorrelated.
   * - ``sync_50ppm_minus_1k``
     - Data MER about 1.1 dB below the genie receiver against 0.5 dB. The
       timing step stays at nominal and the window follows the drift. First-
       frame P2 symbols uncorrelated.
   * - ``loss_return_1k``
     - After the signal returns at another offset the first data cell comes 5
       frames after its first P1 against 3. First-frame P2 symbols
       uncorrelated after the offset load.
   * - ``loss_return_reset_1k``
     - With a core reset during re-acquisition the first data cell comes 4
       frames after the first P1 of the return against 3.
   * - ``loss_return_hold_1k``
     - With an output port held at the loss, data resumes late and a P2
       symbol of the lost frame leaves after the loss.
   * - ``fef_miss_1k``
     - Lock lost after a missed FEF P1 (2 EV_LOSS). FEF slots are counted
       from lock and line up with the transmitter only by chance.
   * - ``csi_awgn_1k``
     - Mean CSI 2.9 dB (P2) and 0.9 dB (data) above the float receiver's per-
       cell SNR at 25 dB AWGN against 0.5 dB.
   * - ``csi_echo_1k``
     - Mean data CSI 0.57 dB above the float receiver's per-cell SNR on a 0
       dB echo against 0.5 dB.

2 Targets Not Met or Not Measured
=================================

The requirements' targets are listed below with their state. Each figure
names the test that measured it.

==============================================  ======================================================
Target                                          State
==============================================  ======================================================
MER of at least 40 dB, noiseless, every size    missed at 1K (31.6 dB data, 27.1 dB P2,
                                                ``t2_mer_noiseless_1k``), 2K (31.6 dB), 4K
                                                (27.9 dB) and 8K (35.1 dB,
                                                ``t2_mer_noiseless_8k``); 16K and 32K are in the
                                                full suite and were not run
MER within 0.2 dB of the float receiver at      missed at 1K: P2 0.32 dB below the float receiver
25 dB SNR with a 0 dB echo in the guard         (``t2_mer_echo_1k``), and 0.48 dB (P2) and 1.10 dB
                                                (data) on a 0 dB pre-echo (``sfn_pre_echo_1k``);
                                                32K not run
MER within 0.2 dB of the float receiver at      met at 32K (data -0.06 dB, P2 -0.12 dB,
25 dB SNR on AWGN (the top-level test plan's    ``t2_awgn_32k``); missed at 1K (data -0.63 dB,
figure)                                         P2 -1.70 dB), 2K, 4K and 8K (P2 down to -4.82 dB
                                                at 8K, ``t2_awgn_8k``); the tests print these
                                                figures and do not check them
P1 in 99 of 100 frames at 0 dB, AWGN            met in the P1 unit testbench (``p1_awgn``, 100 of
                                                100; ``p1_edge_pos`` and ``p1_edge_neg``, 100 of
                                                100 at plus and minus 64.48 spacings)
P1 in 95 of 100 frames on the 0 dB SFN          98 at a 300-sample echo (``p1_sfn_300``), 95 at 512
channel                                         (``p1_sfn_512``), 91 at 512 over four more seeds
                                                (``p1_sfn_512_sweep``), 60 at 1,024
                                                (``p1_sfn_1024``); at the top level the 2K channel
                                                locks but its data cells are wrong
                                                (``p1_sfn_top_2k``)
50 ppm and 20 carrier spacings, MER within      missed at 1K: 1.02 and 1.10 dB below the genie
0.5 dB of a genie receiver, first data cell     receiver (``sync_50ppm_plus_1k``,
within three frames                             ``sync_50ppm_minus_1k``); the first data cell comes
                                                two frames after the first P1 (met); 32K not run
Transform SQNR of at least 55 dB                met at every size (``fft_sqnr_*``, 60.6 dB lowest)
No symbol buffer overrun with all channels      no overrun or deadline event in ``t2_chan2_1k`` and
at full rate                                    in a run of ``t2_chan4_mixed_32k`` cut at 45 ms;
                                                the full four-channel runs are in the full suite
                                                and were not run to their end
CI within ten minutes                           missed; see section 5
Coverage of 90 % of lines and branches          ``make coverage`` exists; it has not been run over
                                                the whole suite, and it is not in CI yet because
                                                of its run time
Mutants                                         29 rows; M12 survives without a test and is not
                                                proved equivalent, M13 is proved equivalent by
                                                eqy, M01 and M18 are waived (see ``mutants.rst``);
                                                not in CI yet because of its run time
``make pnr``                                    ten units laid out with no violation and proved
                                                equal to their RTL; ``bol_chest`` misses setup by
                                                93 ps at the slow corner (from ``fo_tag`` into the
                                                unload pass, through hold buffering) and hold by
                                                2 ps at the fast corner, and its routed netlist is
                                                proved equal to its RTL; the gate-level top-level
                                                test and the start from X are not run
``make synth`` of the full-size design          last run before the changes listed in this file;
                                                not run again
==============================================  ======================================================

3 Features Not Built or Not Tested at the Top Level
===================================================

The following are not built:

* MISO. ``bol_chest`` does not split the pilots of the two transmitters and
  ties its second channel estimate (``ce_h2_re``, ``ce_h2_im``) to zero, so
  the Alamouti combiner of ``bol_eq`` never sees a second channel. The MISO
  carrier maps of ``bol_cell`` are not applied at the top level.
* DVB-T acquisition without firmware help (mode, guard and pilot phase found
  by the block) and a frame alignment that does not depend on the time of an
  APB write.
* A post-FFT correction of the centre carrier (see section 4).
* Cover points of a test plan (covergroups).

The following are built but not tested at the top level: DVB-T with TPS,
the impulse-response and constellation captures, the post-FFT table window
in acquisition (the firmware stand-in uses it only in ``blind_size_1k``), a
second P1 of another size during acquisition, and the drain that frees a
configuration bank in acquisition.

4 Limitations and Weaknesses
============================

The points below were found by reasoning, review or probing and have no
failing test of their own.

Front end and acquisition:

* At a zero carrier offset no blind DC loop can tell the signal's own DC
  line from the ADC offset. The narrow tracking loop only delays its removal,
  and the Wiener interpolation spreads the damaged centre pilot to the
  carriers 8 to 25 from the centre. A pilot-aided correction of the centre
  carrier after the transform is needed to reach 40 dB.
* A white error of about -49 dB on the noiseless 1K data carriers is not
  attributed to any stage, nor is the P2 gap to the float receiver.
* A residual carrier offset of about 0.0013 carriers after lock gives about
  -53 dB of leakage between carriers.
* Overflow drops in the last three core edges before a reset of either
  domain may be missing from ``EV_FIFO_OVF`` (the exact window is in the
  interface specification).
* With an area trigger the P1 decision can arrive after the guard-interval
  unit's deadline once the last path lies more than 256 samples after the
  first (margin 256 - D samples). A late area trigger can leave the P1
  phasor sum empty, and the fraction is then zero.
* Near half a carrier of residual offset, the CP check can miss its margin on
  every sweep. ``bol_ctl`` then stays in its window step until
  ``CTL_TOUT_LOCK``, which the testbench sets to zero.
* A CP pair that spans a P1 counts toward the CP collapse. At 16K and 32K
  that is one pair in five. The slope prediction of ``bol_trk`` is the last
  pair's measurement, unfiltered.
* ``trk_cp_memory_full`` gives a drift error of 7,481 LSB against 129 with
  ``CTL_CPDIST`` 255 and a CP density of 15 %. The shipped tables have about
  2 % continual pilots.
* P2 symbols of the frame whose P1 loads a large carrier offset leave on the
  L1 port with the old offset. The specification does not state what happens
  to them.
* FEF slots are counted from lock, so they line up with the transmitter's FEF
  parts only by chance after a missed FEF P1.
* Turning the pilots by ``CTL_WADV`` limits the usable delay spread to the
  half-width of the Wiener bank around the advance. At Dx 6 that is about 64
  samples at 1K.
* A decoded T2 P1 of another S1 or S2 restarts the acquisition in every state
  from ``P1_OFFSET`` on. No top-level test sends one, and the effect of wrong
  S2 decodes at 0 dB SNR on the acquisition time is not measured.

Registers and tables:

* The carrier flag table is not banked. Flags loaded in the acquisition
  window stay in force after L1, so a signal whose pilot pattern or extended
  carrier mode differs from the loaded flags is classified with the wrong CP
  and reserved-tone sets. Two copies selected by the configuration bank in
  ``bol_chest``, ``bol_cell`` and ``bol_trk`` would cost 294,912 bits a
  channel at 32K.
* The drain that opens the table window and frees the older bank assumes that
  ``dat_room`` after a restart means every estimator slot is free and that
  every symbol leaving ``bol_chest`` reaches ``bol_cell``. A change that breaks
  either keeps the window closed until the lock timeout.
* The constellation capture holds 8,192 cells at 32K, less than a symbol.
  Firmware captures a long symbol in parts by stepping ``G_CON_K0``.
* ``C_CTRL.STOP_TABLES`` is writable but has no function.
* ``TBL_MER`` has no snapshot of a complete period, so a read may span a
  partial period.

Channel estimation and CSI:

* Real DVB-T2 has no continual pilots in P2 or frame-closing symbols. The
  classifier marks CP-flagged carriers in every symbol type, so a table set
  of the standard's shape would mark L1 cells as noise samples.
* The noise factors are computed for the non-causal time filter with the Dy
  in each image's header. In causal mode CSI is about 1.15 dB high.
* The noise factor is stored per Wiener bank but depends on the pilot
  amplitudes, Dy and the time filter. With amplitudes of the standard's 8K
  shape CSI is about 2.7 dB high. In DVB-T all continual pilots sit at one
  phase, which moves CSI by about 0.5 dB.
* CSI counts the interpolation error at the continual pilots as noise, so it
  reads up to 1.5 dB low under a 0 dB echo. CSI saturates at 36.1 dB, below
  the 40 dB operating range.
* After a restart, symbols of the old generation may take the factor of a
  newly loaded bank. A factor written as a sign-extended coefficient becomes
  0 or is clamped to 1.0, factors cannot be read back, and the cell tag has
  no CSI-valid bit.
* The first-frame P2 MER of ``t2_awgn_1k`` is about 20.3 dB against 23.5 dB
  for the float receiver, and only 0.45 dB of the gap is attributed to the
  acquisition configuration's Wiener bank.

Scheduling and implementation:

* The FFT scheduler applies earliest-deadline-first within each memory set. A
  small job preempts a large one whatever their deadlines.
* A data job of a channel must not start before the previous one has
  unloaded, which the scheduler meets because a channel's data jobs share one
  memory set.
* Several paths meet 400 MHz only after repair in layout (see
  ``implementation.rst``). ``bol_adc`` meets 400 MHz in synthesis by a
  foretold 3 ps.

5 Continuous Integration
========================

``.ci/run`` took 34 minutes on eight cores from a clean clone (``make test``
33 minutes of wall time and 230 minutes of processor time over 199 tests,
lint and the elaboration check the rest). That is within 45 minutes on eight
cores but far past the ten-minute aim, and on two cores the suite would take
close to two hours. The top-level tests take most of it. The 16K and 32K runs
and the four-channel runs are in ``dv/top/tests_full.txt`` and run only with
``make test SUITE=full``.
