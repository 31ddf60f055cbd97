==============================
Bolero-DEMOD Known Issues
==============================

1 Failing Tests
===============

The tests below fail and stay in the suite. ``dv/known_issues.txt`` names
them, so ``make test`` runs them and reports them apart without failing.

=========================  ===================================================================
Test                       Reason
=========================  ===================================================================
``adc_loops``              The blind IQ correction reaches 51.8 to 54.0 dB image rejection of
                           its mean estimate against the 55 dB stage budget, and 43 to 45 dB
                           instantaneous at ``CTL_IQ_SH`` 6.
``p1_sfn_512``             A 0 dB echo 512 samples after the main path cancels both P1
                           correlators. 84 of 100 frames are detected and decoded against the
                           95 of 100 target. The 300-sample echo gives 97 of 100.
``t2_mer_noiseless_1k``    Noiseless data MER is 32.1 dB against the 40 dB target (P2 26.9
                           dB). The DC loop takes in the signal's own spectral line at DC and
                           leaves a residual on the centre carriers. Outside carriers 419 to
                           433 the data MER is 39.5 dB. The acquisition configuration's
                           Wiener bank also lowers the P2 MER of the first frames.
``t2_mer_echo_1k``         The MER meets its target (data +0.05 dB and P2 -0.17 dB from the
                           float receiver on a 0 dB echo at 25 dB SNR), but the firmware
                           stand-in's L1 signalling has no coding and takes a bit error at the
                           7.7 dB P2 MER of this channel.
``t2_awgn_32k``            The 32K channel loses lock twice before it locks, and the run
                           takes 11 to 29 minutes. The cause is not found.
=========================  ===================================================================

2 Targets Not Met or Not Measured
=================================

The requirements' targets are listed below with their state.

==============================================  ======================================================
Target                                          State
==============================================  ======================================================
MER of at least 40 dB, noiseless, every size    missed at 1K (32.1 dB, ``t2_mer_noiseless_1k``);
                                                other sizes not measured at the top level
MER within 0.2 dB of the float receiver at      met at 1K on the MER figures, test fails on L1
25 dB SNR with a 0 dB echo in the guard         (``t2_mer_echo_1k``); other sizes not measured
P1 in 99 of 100 frames at 0 dB, AWGN            met in the P1 unit testbench (``p1_awgn``, 100 of
                                                100); not run at the top level
P1 in 95 of 100 frames on the 0 dB SFN          97 at a 300-sample echo, 84 at 512 (``p1_sfn_300``,
channel                                         ``p1_sfn_512``); not run at the top level
50 ppm and 20 carrier spacings, MER within      not run at the top level; the estimators are
0.5 dB of a genie receiver, first data cell     checked at 50 ppm in ``trk_est_32k_50ppm``
within three frames
Transform SQNR of at least 55 dB                met at every size (``fft_sqnr_*``, 60.6 dB lowest)
CI within ten minutes                           missed; ``.ci/run`` took about 21 minutes on
                                                eight cores, most of it in the top-level tests
Coverage of 90 % of lines and branches          ``make coverage`` exists; it has not been run over
                                                the whole suite, and it is not in CI yet because
                                                of its run time
Mutants                                         29 rows run by ``make mutants``; five survivors
                                                without a new test and one row (M29) without a
                                                verdict (see ``mutants.rst``); not in CI yet
                                                because of its run time
``make pnr``                                    ten units laid out with no violation and proved
                                                equal to their RTL; ``bol_chest`` misses setup by
                                                56 ps at the slow corner and its equivalence check
                                                gave no verdict; the gate-level top-level test and
                                                the start from X are not run
==============================================  ======================================================

3 Features Not Built or Not Tested at the Top Level
===================================================

The following are not built:

* CIR capture and constellation capture (their table ids answer ``pslverr``).
* Cover points of a test plan (covergroups).

The following are built but not tested at the top level: MISO, FEF parts,
DVB-T with TPS, a second active channel, builds other than the default,
Doppler, CW interference, phase noise, and signal loss with return at another
offset. The channel model supports these impairments, but no top-level test
uses them yet.

4 Limitations and Weaknesses
============================

The points below were found by reasoning, review or probing and have no
failing test.

* ``CFG_NP2`` has four bits, so a frame holds at most 15 P2 symbols. The
  standard's 1K mode uses 16.
* The carrier flag table depends on the FFT size, which is known only after
  P1, but tables may be written only while the channel is stopped. Firmware
  must load the flags for the expected size before it starts the channel.
* The DC loop cannot tell the signal's own DC line from the ADC offset. A
  post-FFT correction of the centre carrier is needed to reach 40 dB.
* The FFT scheduler applies earliest-deadline-first within each memory set. A
  small job preempts a large one whatever their deadlines.
* The ADC FIFO reports overflow by a toggle, so two drops within the
  synchronizer latency are counted once.
* A data job of a channel must not start before the previous one has
  unloaded, which the scheduler meets because a channel's data jobs share one
  memory set.
* The noise variance is not corrected for the bias of the Wiener bank and time
  filter, so CSI is off by a constant factor that depends on the bank.
* ``bol_eq.v``, ``bol_fft_core.v`` and ``bol_gi_metric.v`` run past the
  600-line guideline.
* Several paths meet 400 MHz only after repair in layout (see
  ``implementation.rst``).
