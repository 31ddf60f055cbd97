==============================
Bolero-DEMOD Known Issues
==============================

1 Failing Tests
===============

The tests below fail and stay in the suite. ``dv/known_issues.txt`` names them,
so ``make test`` runs them and reports them apart without failing. The
verification plan (section 5.8) gives the suite of each, and for a test of
the full suite (``make test SUITE=full``) the CI test that stands for it.
Where a figure below comes from a run on an earlier commit than the
release, the row says so, and ``dv/results.txt`` gives the commit of every
test's last run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``t2_mer_noiseless_1k``
     - Noiseless MER P2 36.80 dB against 40 dB (data 46.17 dB and closing 46.06
       dB meet it). P2 carriers 419 to 433 at 20.5 dB and the others at 42.2
       dB, because the centre-carrier correction acts on the locked
       configuration only and the P2 symbols of the acquisition frames keep the
       line at DC.
   * - ``t2_mer_noiseless_2k``
     - Noiseless MER data 34.0 dB, P2 33.5 dB, closing 34.1 dB against 40 dB.
       The blind IQ loop converges to the signal's own improperness, and the
       centre carriers are damaged as at 1K (carriers 845 to 859: P2 24.1 dB,
       data 25.8 dB).
   * - ``t2_mer_noiseless_4k``
     - Noiseless MER P2 27.8 dB against 40 dB (data 45.0 dB and closing 43.2 dB
       meet it). The four P2 symbols of the frame in which windows start are
       issued from the ring before the CP check and the fractional step and
       keep the P1 fraction error (20.8 to 21.1 dB), every later P2 symbol
       reaches 40.7 dB or better.
   * - ``t2_mer_noiseless_8k``
     - Noiseless MER P2 22.3 dB against 40 dB (data 41.6 dB and closing 42.3 dB
       meet it). The two P2 symbols of the frame in which windows start keep
       the P1 fraction error (15.2 to 15.4 dB), the later P2 symbols reach 38.8
       to 41.8 dB with the centre carriers at 12.1 dB.
   * - ``p1_sfn_512_sweep``
     - A 0 dB echo at 512 samples splits the P1 peak. 93 of 100 found over
       seeds 11 to 14 against 95 (float model 93).
   * - ``p1_sfn_1024``
     - A 0 dB echo at 1,024 samples spreads the frame timing and biases the
       fraction. 77 of 100 found against 95 (float model 77).
   * - ``eq_csi_wiener_b3_rand``
     - Mean CSI of the RTL's own seed -0.35 dB from the true SNR against
       0.3 dB, with the RTL matching the float receiver cell by cell. Over 20
       seeds the float receiver gives -0.12 dB (5 % point -0.25 dB), so the
       seed lies in the low tail of the estimate's spread. The mean is lowered
       by the interpolation error of bank 3 at the continual pilots, which the
       noise factor does not remove. Run by hand at 45 dB with the test's
       stimulus, the float receiver's variance reads 4.1 dB high with bank 3
       and 0.7 dB high with bank 1.
   * - ``p1_sfn_top_2k``
     - Locks at 24.2 ms. Cells stop following from frame 5: the lock frame is
       windowed from a P1 timing near the first path, and after the window
       moves 154 samples the 256-sample data bank (capped by the P2 bank
       pairing) cannot hold the 300-sample spread. The float receiver finds no
       P1.
   * - ``echo_inside_guard_1k``
     - Locks with no loss and the window check passes. P2 and data MER 0.51 and
       0.27 dB below the float receiver against 0.2 dB, most of the P2 loss in
       the acquisition frames, whose windows follow the P1 timing that varies
       by 20 samples between frames.
   * - ``echo_past_guard_1k``
     - No lock: the 144-sample 0 dB pair lies at 90 percent of the half-span of
       the widest P2 bank that fits P2DX 6 and outside the 128-sample data bank
       paired with it. L1-port MER -8.5 dB, float receiver P2 1.9 dB.
   * - ``cw_p1_band_1k``
     - No lock with a CW at signal power in the P1 band: every L1 decode
       implausible at an L1 port MER of 9.2 dB. The float receiver's P1
       detector finds no P1, and the requirements give no CW level.
   * - ``csi_echo_1k``
     - Mean CSI -0.43 dB (P2) and -0.88 dB (data) from the receiver's channel
       SNR on a 0 dB echo at 32 samples against 0.5 dB. The first two data
       symbols after lock are windowed from the P1 timing, 29 samples from
       the midpoint of the paths, so one path lies outside the span of bank 1.
       Their channel estimates and cells are poor (cell MER 7.7 and 7.9 dB
       against 11.2 and 10.9 dB for the float receiver), and the CSI of the
       second reads -13.4 dB on the residuals of the first. The window moves
       at the third data symbol, where the noise estimate restarts. The rest
       of the shortfall is the interpolation error of bank 1 at the continual
       pilots, which the noise factor does not remove.
   * - ``gi_metric_t2_echo_248_2k_seed6``
     - 2K guard 1/8 with a 0 dB echo at 248 samples: the true guard's peak
       wanders beyond the run tolerance and no guard is found within the 24
       periods the metric testbench holds (no wrong guard is found).
   * - ``gi_metric_t2_echo_248_2k_seed8``
     - 2K guard 1/8 with a 0 dB echo at 248 samples: the true guard's peak
       wanders beyond the run tolerance and no guard is found within the 24
       periods the metric testbench holds (no wrong guard is found).
   * - ``chest_miso_dx6_dy2_nofc``
     - MISO at Dx 6 (1K, Dy 2, bank 1): estimates -28.8 dB against the true
       channels, limit -35 dB, while matching the reference within 3.8 LSB.
       Four taps per sign class at 12-carrier spacing.
   * - ``dvbt_echo_2k``
     - 0 dB echo at half the 1/8 guard: data MER 10.13 dB, 0.37 dB below the
       float receiver (10.50 dB) against 0.2 dB.
   * - ``miso_noiseless_1k``
     - Noiseless MISO MER P2 36.7 dB, data 29.5 dB, closing 39.2 dB against 40
       dB. The acquisition window places the first path 59 samples in, not
       CTL_WADV (32), so data symbols 8 to 11 of the first frame of the data
       bank, unloaded before the first window move, get H1 6.6 % low from the
       narrow MISO bank (gain 1.06 to 1.07, MER 20 to 21.5 dB) and acquisition
       P2 loses 4 to 6 dB in the band-edge eighths.
   * - ``miso_awgn_1k``
     - No lock: the CP integer check finds -4 carriers in MISO (19 CPs at 1K
       carry H1 + H2 or H1 - H2 of their class, metric 1.11 at the true offset
       against 1.31 at -4). The integer correction at CP_FOUND puts the carrier
       4 spacings off and every later P2 is uncorrelated (L1 port -6.34 dB,
       model 17.14 dB).
   * - ``miso_awgn_32k``
     - The float receiver finds no P1 with the second transmitter 768 samples
       late, so no comparison. The block locks (P2, data, closing 17.16, 19.49,
       17.22 dB).
   * - ``miso_late_tx2_1k``
     - Second transmitter 92 samples late: window ends at -108 samples against
       -42 and MER P2, data, closing 3.2, 2.5, 1.5 dB (float receiver 1.3, 1.5,
       1.2 dB). The window moves (0, -28, -37 and on) fit the second
       transmitter lying past the 170-sample span of a class job from the
       acquisition window and its alias being taken as the first path, not
       confirmed tap by tap.
   * - ``miso_noiseless_32k``
     - No guard found at 32K before the guard decision gave a P1-confirmed
       carry precedence, so MISO was not reached (it gave 47.3, 42.9 and 43.5
       dB on an earlier RTL). Not run since.
   * - ``t2_mer_echo_1k``
     - 0 dB echo at 32 samples: data MER 0.56 dB below the float receiver
       (10.33 against 10.89 dB) against 0.2 dB, P2 0.16 dB below meets it.
       The first two data symbols after lock, windowed from the P1 timing
       (section 4), read 6.6 and 6.7 dB against 12.8 and 11.1 dB for the
       receiver, and the later symbols lie about 0.1 dB below it. An
       earlier run gave P2 0.27 dB and data 0.12 dB below, with the
       first-frame P2 symbols, windowed before the fractional step, 1.6 dB
       below the receiver. Before the midpoint window rule and the receiver's
       per-frame window the test passed only because the float receiver was 2.4
       dB the weaker.
   * - ``echo_inside_guard_32k``
     - No lock in 81.5 M cycles: guard found at 123.6 ms, EV_LOSS at 144.4 ms,
       P1s of the 0 dB echo at 4,088 samples seldom detected. Float receiver
       finds no P1.
   * - ``echo_past_guard_32k``
     - No lock in 81.5 M cycles: guard found at 135.9 ms, EV_LOSS at 156.6 ms.
       Float receiver finds no P1.
   * - ``t2_mer_noiseless_32k``
     - No lock: after the first P1 (21.07 ms) and the configuration load the
       control unit stays in GI to the watchdog at 203.84 ms, no guard found
       and no timeout. The float receiver finds every P1 and guard 4096.
   * - ``sfn_pre_echo_32k``
     - No lock when run before the guard decision gave a P1-confirmed carry
       precedence at 32K (the control unit stayed in GI from the first P1 to
       the watchdog). Not run since. The float receiver finds no P1 under the
       300-sample 0 dB pre-echo.
   * - ``t2_awgn_32k``
     - Passed in the full suite on the RTL before this release's changes
       (data and P2 MER 0.10 and 0.04 dB below the float receiver, first data
       cell four frames after the first P1, against the three-frame target).
       On this release a T2 acquisition at 32K has no symbol pair for the
       fractional step (design review, section 12, R2), and the run on its
       RTL had not ended when the release was made.
   * - ``sync_50ppm_plus_32k``
     - No guard confirmed: with 50 ppm the guard copy lies 1.64 samples from
       r[n+N] at 32K, correlation about 0.21 against the 0.4 threshold (the
       guard decision takes at most 24.8 ppm at 32K and 49.6 ppm at 16K).
       Bol_ctl stays in GI to the watchdog, no lock. The float receiver finds
       no guard either.
   * - ``sync_50ppm_minus_32k``
     - Not run. By the guard decision's sampling-offset limit (24.8 ppm at 32K)
       no guard is found with 50 ppm, as in sync_50ppm_plus_32k.
   * - ``csi_causal_dy4_1k``
     - Mean CSI -0.59 dB (P2) and -0.55 dB (data) from the receiver's
       per-cell SNR against 0.5 dB. Before the noise estimate restarted at
       the first window move after lock the run gave -0.71 and -0.73 dB, and
       with the causal factor left at its steady state -1.47 and -1.64 dB.
       The residuals of the first locked frame therefore still exceed the
       correction's model. The reason was not found. It is not the noise of
       the P2 seed, which is 1.02 observations for the bank in use.
   * - ``csi_high_snr_1k``
     - At 45 dB SNR the binary16 CSI no longer saturates and no cell is at
       full scale, but mean CSI reads 3.33 dB (P2) and 3.19 dB (data) below
       the channel's per-cell SNR. The block's own data cells reach about
       41 dB, so a CSI that follows the noise seen at the pilots reads below
       the channel SNR that the test takes as its reference.
   * - ``cp_step_half_1k``
     - No hang: with half a carrier left at the CP check the channel locks,
       but with the carrier word at +10.578 carriers against +10.5 to the end,
       so data MER is 9.26 dB below the receiver that is given the step. The
       tracking loops do not pull in the 0.08-carrier error.
   * - ``fef_phase_unknown_miss_1k``
     - The frame configuration (``CFG_FEFINT`` 4) loads before the blanked P1
       of FEF part 0, and before lock 20 P2 symbols on the L1 port (tags
       frame 4 to 6, 14.1 to 20.7 ms) match no sent symbol. ``EV_FEF`` fires
       at 23.86 ms in the middle of sent frame 6, a FEF slot counted from the
       guessed phase. Lock comes at 31.05 ms after the FEF P1 of part 1, and
       from then on every frame and the next FEF part pass. With
       ``CFG_FEFINT`` 3 (configuration loaded after the start of frame 2, so
       FEF part 0 follows the slot the guess gives it) the same test passed.
   * - ``t2_pp_change_8k``
     - Locks at 32.05 ms, four frames after the first P1, and the run ends
       before the change of pilot pattern, so only the list of pattern 3 is
       loaded against the expected patterns 2 and 3. P2 MER 6.06 dB below the
       float receiver, the first frame's P2 16.0 dB.
   * - ``t2_awgn_16k``
     - Run on the RTL before this release's changes: lock at 52.2 ms, data MER
       0.20 dB below the float receiver, first data cell four frames after the
       first P1. The float receiver decides guard 2,432 against the 2,048
       sent, which fails the test.
   * - ``t2_mer_noiseless_16k``
     - Run on the RTL before this release's changes: data 42.8 dB and closing
       43.4 dB meet 40 dB, P2 30.2 dB misses it (the first P2 28.4 dB). The
       float receiver decides guard 2,432 against the 2,048 sent.
   * - ``t2_awgn_16k_max16k``
     - As ``t2_awgn_16k`` on the MAX_FFT 16K build, on the RTL before this
       release's changes.
   * - ``p1_noise_long``
     - The stimulus of 2,000 frames grew to 23 GB in the generator, and the
       kernel ended it on the 24 GB machine before the simulation ran.

2 Targets Not Met or Not Measured
=================================

The requirements' targets are listed below with their state. Each figure
names the test that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - MER of at least 40 dB, noiseless, every size
     - Data and closing symbols meet it at 1K (45.7 and 46.6 dB,
       ``t2_mer_noiseless_1k``), 4K (46.2, 46.4 dB) and 8K (45.2, 45.3 dB).
       P2 misses at 1K (35.7 dB), 4K (27.9 dB) and 8K (22.3 dB): the P2
       symbols of the acquisition frames keep the line at DC, which the
       centre-carrier correction removes only from the locked frames, and
       those windowed before the fractional step keep the P1 fraction error.
       2K misses on every type (data 34.2, P2 33.7, closing 34.6 dB), limited
       by the image that the blind IQ loop leaves; the image measurement after
       the transform is not built. At 32K a noiseless run delivered P2 and
       data cells after the fix of the guard decision but did not finish, and
       16K was not run. DVB-T 2K reaches 41.5 dB (``dvbt_mer_noiseless_2k``).
       MISO misses at 1K (``miso_noiseless_1k``).
   * - MER within 0.2 dB of the float receiver at 25 dB SNR with a 0 dB echo
       in the guard
     - Data meets it at 1K on a 32-sample echo (-0.12 dB) and P2 misses
       (-0.27 dB, ``t2_mer_echo_1k``), against a float receiver that now
       places every frame's window from that frame's paths. Just inside the
       guard the block locks, with P2 and data 0.51 and 0.27 dB below the
       float receiver (``echo_inside_guard_1k``). A 0 dB pre-echo passes
       (``sfn_pre_echo_1k``). No lock just past the guard at 1K or at 32K.
       DVB-T 2K misses by 0.37 dB (``dvbt_echo_2k``, not run again).
   * - MER within 0.2 dB of the float receiver at 25 dB SNR on AWGN (the
       top-level test plan's figure)
     - Data meets it at 1K (-0.07 dB, ``t2_awgn_1k``), 4K (-0.06 dB) and 8K
       (-0.02 dB) and misses at 2K by 0.01 dB (-0.21 dB). P2 misses at 1K
       (-0.30 dB), 2K (-0.30 dB) and 8K (-4.01 dB, the ring-back P2 symbols)
       and meets it at 4K (-0.20 dB). These T2 tests print the figures and do
       not check them. DVB-T 2K meets it at guard 1/32 (-0.12 dB,
       ``dvbt_awgn_2k_g32``) and beside a T2 channel (``t2_dvbt_chan2``);
       guard 1/4 was not run again.
   * - P1 in 99 of 100 frames at 0 dB, AWGN
     - Met in the P1 unit testbench (``p1_awgn``, 100 of 100; ``p1_edge_pos``
       and ``p1_edge_neg``, 100 of 100 at plus and minus 64.48 spacings). At
       the top level the four ``p1_edge_*_1k`` tests lock and deliver data.
   * - P1 in 95 of 100 frames on the 0 dB SFN channel
     - 98 at a 300-sample echo (``p1_sfn_300``), 96 at 512 (``p1_sfn_512``),
       93 at 512 over four more seeds (``p1_sfn_512_sweep``), 77 at 1,024
       (``p1_sfn_1024``), each equal to the float model. At the top level the
       2K channel locks but its data cells go wrong (``p1_sfn_top_2k``).
   * - 50 ppm and 20 carrier spacings, MER within 0.5 dB of a genie receiver,
       first data cell within three frames
     - Met at 1K: 0.09 dB below the genie receiver, first data cell two
       frames after the first P1 (``sync_50ppm_plus_1k``). The negative
       offset gave 0.38 dB on an RTL before the continual-pilot lists and the
       coarse sampling pull-in and was not run again
       (``sync_50ppm_minus_1k``). Missed at 16K and 32K by the guard decision,
       which correlates at a lag of exactly ``N`` and accepts at most 49.6 ppm
       at 16K and 24.8 ppm at 32K (guard-interval unit, section 3.4).
       ``sync_50ppm_plus_32k`` finds no guard.
   * - Transform SQNR of at least 55 dB
     - Met at every size (``fft_sqnr_*``, 60.6 dB lowest).
   * - No symbol buffer overrun with all channels at full rate
     - Met: no overrun, no late job and every cell once, in order and
       tagged, in ``t2_chan2_1k``, ``t2_chan4_mixed_32k`` (78.2 ms) and
       ``t2_chan4_32k`` (78.9 ms), both four-channel runs to their end on an
       earlier RTL and not run again on this release. In
       ``t2_chan4_mixed_32k`` the 1K channels 1 and 2 lock with carrier words
       of 0.201 and 0.393 carriers for offsets of 0.1 and 0.2, and give 13.5
       and 7.6 dB data MER against 29.1 dB; that test has no MER target.
   * - CI within ten minutes
     - Missed: 12 minutes 41 seconds on eight cores for ``.ci/run``, and
       about 47 minutes estimated on two cores against the 60-minute limit,
       not measured (section 5).
   * - Coverage of 90 % of lines and branches
     - ``make coverage`` exists; it has not been run over the whole suite,
       and it is not in CI because of its run time.
   * - Mutants
     - 30 rows. Every row but the waived M01 was run alone on this release
       against the test that the table names, or by its proof
       (``python3 dv/mutants/run.py --ids``). 25 are killed, and M12, M13,
       M18 and M30 are proved equivalent. M16 survives ``fft_sqnr_1k`` and
       ``fft_sqnr_1k_random_init`` in the event simulator, because its
       mutated bit lies past the range of a word, and is killed by
       ``fft_sqnr_1k_verilator``. The other transform tests were not run on
       it. The rows of the units whose own tests pass (cell, csr, ctl, fft,
       rsmp and trk) run in CI from ``dv/mutants/tests.txt``, 12 entries in
       97 processor-seconds. M01 does not run, and M13's proof takes 15
       minutes, so it is not in CI. The rows of chest, eq, gi and p1 are not
       in CI, because those units have tests listed in section 1.
   * - ``make pnr``
     - Ten units laid out with no violation and proved equal to their RTL.
       ``bol_chest`` misses setup by 93 ps at the slow corner (from
       ``fo_tag`` into the unload pass, through hold buffering) and hold by
       2 ps at the fast corner after two attempts at the path, and its routed
       netlist is proved equal to its RTL. Layout was not run again on the
       RTL of this release. The gate-level top-level test and the start from
       X are not run.
   * - ``make synth`` of the full-size design
     - Met by the estimate with 15 ps to spare (1,043,091 cells, 1.33 mm2,
       ``make synth``) on this release's RTL before its last review fixes
       (the P1 timing check across FEF parts, the collapse hold-off in
       symbols, the list written bit and the coarse sampling pull-in). Before
       repair the worst path is the FLL gain of ``bol_trk`` (-332 ps), then
       the CPE pipeline of ``bol_trk`` (-268 ps), the data-delay write data
       of ``bol_chest`` (-251 ps) and the correlator multiply of ``bol_p1``
       (-246 ps). The synthesis counted 22 copies of a 256 by 16-bit array
       in flops in ``bol_chest``, about 23 % of the gates by its own rough
       count.

3 Features Not Built or Not Tested at the Top Level
===================================================

The following are not built:

* The image measurement after the transform (architecture, section 6.4).
  The IQ loop of ``bol_adc`` stays blind.
* The capture of both jobs of a MISO impulse-response pair and
  ``G_CIR_EXP2`` (interface, section 5.1, and the register map, section 2).
  ``bol_csr_cap_cir`` still takes one job, which is the odd-class job when
  the capture is armed between the two, and offset 0x014 is not decoded.
* Erasure or a notch of the carriers next to a CW tone.
* Cover points of a test plan (covergroups).

The following are built but not tested at the top level: the post-FFT table
window in acquisition beyond ``blind_size_1k``, a second P1 of another size
during acquisition, the drain that frees a configuration bank in acquisition,
the DVB-T pilot phase under a 0 dB echo (tested in ``gi_spphase_echo`` only),
the P1 carry of the guard decision (the top-level tests find the guard
before the second P1), and the sampling pull-in at 32K.

The continual-pilot lists were run at the top level at 1K only
(``t2_awgn_1k``, ``t2_pp_change_1k``, ``t2_fc_change_1k``,
``t2_mer_noiseless_1k``, ``miso_switch_1k``, ``csi_awgn_1k``) and in DVB-T at
2K (``dvbt_awgn_2k_g32``). ``t2_pp_change_8k`` was added to the full suite and
has not been run, and no test of 16K or 32K, of the extended carrier mode or
of a MISO acquisition on the P2 pilots (``miso_awgn_1k``) was run on this
change, so whether the P2-pilot integer check cures the MISO failure of
section 1 is not known.

4 Limitations and Weaknesses
============================

The points below were found by reasoning, review or probing and have no
failing test of their own.

Front end and acquisition:

* At a zero carrier offset the blind DC and IQ loops converge to the
  signal's own line at DC and its own improperness (image 36.5 dB below the
  signal at 2K). No loop bandwidth removes either. The centre-carrier
  correction after the transform removes the line from the locked frames
  only, so the P2 symbols of the acquisition frames keep it.
* The centre-carrier measurement is biased when paths lie more than about
  ``N / (3 S)`` samples after the window advance, fully in DVB-T, whose pilot
  sign at the centre carrier is fixed. Firmware must then leave ``CTL_CCEN``
  low, and the block gives it no figure to decide by.
* The P2 symbols of the frame in which T2 windows start are issued from the
  ring before the CP check and the fractional step, and keep the P1 fraction
  error (20.8 to 21.1 dB at 4K and 15.2 to 15.4 dB at 8K noiseless, 14.5 dB
  at 8K and 25 dB SNR, ``t2_mer_noiseless_4k``, ``t2_mer_noiseless_8k``,
  ``t2_awgn_8k``). Keeping them off the L1 port needs a change to ``bol_gi``
  or ``bol_cell`` that has not had the architecture review.
* With an area trigger the P1 decision can arrive after the guard-interval
  unit's deadline once the last path lies more than 256 samples after the
  first (margin 256 - D samples). A late area trigger can leave the P1
  phasor sum empty, and the fraction is then zero.
* The CP check on P2 pilots uses a margin of 33/32, which
  ``trk_cp_p2_32k_res42`` checks at 32K, 25 dB and 0.42 carriers. The lower
  margin accepts a wrong candidate more easily where few P2 pilots are
  summed (about 140 at 1K), and no unit test measures that rate at low SNR.
* Near half a carrier of residual offset, the CP check can miss its margin on
  every sweep, and ``bol_ctl`` restarts the channel after eight such sweeps
  (``ctl_acq_bounds``). A residual that stays near half a carrier at every
  acquisition, for example from a bias of the P1 fraction, restarts it again
  each time. No top-level test places the residual there.
* A CP pair that spans a P1 counts toward the CP collapse. At 16K and 32K
  that is one pair in five.
* ``trk_cp_memory_full`` gives a drift error of 7,481 LSB against 129 with
  ``CTL_CPDIST`` 255 and a CP density of 15 %. The shipped tables have about
  2 % continual pilots.
* In acquisition the windows that start before the P1 offset load are
  skipped, so L1 is read from the frame after the first P1. The floor covers
  the P1 offset load only, not the corrections of the CP check.
* The sampling pull-in counts only CP pairs with a correlation of 3/4 or
  more, so at very low SNR it may never complete. At 32K it averages a
  single pair.
* Lock waits for a FEF P1 taken by a gate of the flywheel. With the P1s of
  the first two FEF parts blanked and ``CFG_FEFINT`` 3 the first data cell
  came in frame 9, 8 frames after the first P1 (lock at 36.49 ms,
  ``make test TEST=fef_phase_unknown_1k``). Before the phase is confirmed,
  every gate that closes without a decoded P1 costs the windows of one T2
  frame, also when it was a T2 slot, and two FEF P1s missed in a row before
  lock restart the channel at the bound of ``2 CFG_FEFINT + 3`` frame starts.
  Neither of these two is measured at the top level.
* In T2 acquisition a collapse with no decoded P1 after it is declared only
  after 2^23 samples (0.92 s at 9.14 MS/s), unless ``adc_sig_present`` falls
  or ``CTL_TOUT_LOCK`` ends it first.
* A restart now waits in RESTART until the symbols that the channel
  estimator releases are drained, about 334,000 core cycles (0.84 ms) for
  the three symbols waiting at 32K lock and at most 445,456 for four slots
  (architecture, section 6.3). A drain condition that never comes would hold
  the channel in RESTART, which only the control unit's bound checker flags.
* With a 50 ppm sampling offset the guard copy lies ``N e`` samples from
  ``r[n + N]``, 1.64 samples at 32K, and the guard correlation falls to about
  0.21 against the 0.4 threshold, so no guard is confirmed
  (``sync_50ppm_plus_32k``). ``sync_50ppm_minus_32k`` and 50 ppm at 16K
  (0.39) fail the same way by the same reasoning and were not run.
* A P1 decided while the ADC clips, before the long AGC block that shows the
  clipping has ended, is not caught by the burst-mode rule. The P1 timing
  check then restarts the channel at the next decoded P1, T2 or FEF, if the
  timing is off by more than the guard (``gi_win_slip``). In
  ``loss_return_1k`` the burst-mode rule discarded the first P1 of the
  return, so the timing check was not exercised at the top level. The check
  also restarts an acquisition whose timing was right when a T2 P1 or a FEF
  P1 was missed altogether in the frame before, when a FEF P1 failed its
  decode there, or when two P1s failed their decode in the frame (the
  check is then void), which no top-level test measures. In ``fef_miss_acq_1k`` the blanked P1
  of FEF part 1 puts the next T2 P1 (11.56 ms) 20,000 samples further on,
  off the symbol grid, and the channel restarts with ``EV_LOSS`` before it
  acquires again.
* The FEF phase is taken from an acquisition FEF P1 only when the
  configuration loads at the first T2 frame after that FEF part
  (guard-interval unit specification, section 4.6). When it loads later,
  lock waits for a gate to take a FEF P1 and can come ``CFG_FEFINT + 3``
  frames after the first P1, beyond the three-frame target. No test
  measures that case.
* The collapse hold-off of four symbols with valid CP products after a
  decoded T2 P1 also counts the symbols of the old timing still in the
  transform and tracking pipeline when the decode arrives, so it waits for
  fewer than four symbols of the restarted frame. The number in flight was
  not measured. No top-level
  test measures the hold-off at 16K or 32K (``ctl_acq_bounds`` runs the 16K
  schedule on the control unit alone).
* A FEF P1 decoded in P1_SEARCH sets ``EV_P1_FOUND`` while the search goes
  on, and the control unit drops a configuration load that lands before the
  next decoded T2 P1. Firmware that commits on the event without waiting for
  the acquisition window (``C_ST_STATE[13]``) leaves the channel in WAIT_CFG
  with no timeout to end it while ``CTL_TOUT_LOCK`` is zero. The testbench
  stand-in waits for the window. Without that wait ``fef_miss_acq_1k`` hangs
  after the restart above, whose first decoded P1 is that of FEF part 2.
* A P1 decoded less than ``N + N_G`` samples after the previous one is
  taken for its echo and dropped (``gi_second_p1_in_gate``). At 32K a 0 dB
  echo near 4,096 samples still keeps the channel from lock
  (``echo_inside_guard_32k``, ``echo_past_guard_32k``).
* The P2 bank must be the data bank plus one and fit the P2 grid, so at
  ``P2DX`` 6 the data span is capped at ``N / 8``. A 0 dB pair wider than the
  data bank (300 samples at 2K, 144 samples at 1K) is not equalized
  (``p1_sfn_top_2k``, ``echo_past_guard_1k``).
* In acquisition the P2 windows follow the P1 timing, which lies between the
  paths of a 0 dB pair and varies by about 20 samples from frame to frame,
  so acquisition P2 symbols lose about 1 dB under a 0 dB echo near the guard
  (``echo_inside_guard_1k``).
* A pair of paths further apart than the span of a job is read folded. At 1K
  with guard 1/8, ``CTL_WADV`` 64 and Dx 6, a -6 dB echo at 115 samples read
  folded on the first job after acquisition stays 79 samples past the guard
  (Design Review, section 11, W4). No test runs the case.
* An integer correction or pull-in at lock after the centre-carrier average
  has started does not clear it, and the old average takes about 18 frames
  at 32K to decay (Design Review, section 11, W11). Firmware can clear it by
  writing ``CTL_CCEN`` low for one symbol. No test runs the case.
* A decoded T2 P1 of another S1 or S2 restarts the acquisition in every state
  from ``P1_OFFSET`` on, except a change between T2_SISO and T2_MISO with the
  same S2. No top-level test sends another size, and the effect of wrong S2
  decodes at 0 dB SNR on the acquisition time is not measured.

Guard decision and DVB-T:

* The run of twelve hits needs 13 symbol periods. With the testbench's short
  8K frames the first data cell comes four frames after the first P1
  (``t2_awgn_8k``), and at 32K the three-frame target would be missed.
* A P1 carry of the guard decision is confirmed by the channel's last P1
  detection. A false detection, or a FEF P1, placed 2,048 + N/2 to 2,048 +
  4N samples before a wrong guard's carried peak confirms that carry too. A
  detection more than 8,192 samples after the carried peak ends the true
  guard's run (an echo delay above 4,062 + N/2), which is not tested. The
  float receiver assumes every detection arrives 4,810 samples after its P1.
* A 0 dB echo near the guard length can keep the true guard's peak wandering
  beyond the run tolerance, so no guard is found for more than 24 periods at
  2K.
* In DVB-T, ``EV_CP_FOUND`` can repeat while the pilot phase is
  unconfirmed. ``C_TALIGN`` names a symbol only within 255 frames and 4,095
  symbols of it. The drop of a partial frame's data cells is tested in
  ``cell_dvbt_part``, ``gi_align`` and at the top level in
  ``dvbt_talign_move_2k``. A
  locked frame cut short by a second disagreeing write before its first
  carrier reaches ``bol_cell`` is dropped with the partial frames around it
  (cell mapper specification, section 3.7). A further write before a pending
  partial frame starts is covered by assertions only.
* A ``C_TALIGN`` write whose positions disagree with the confirmed
  scattered-pilot phase modulo 4 is taken, not refused. A wrong TPS decode
  written by firmware therefore moves the scattered-pilot positions of every
  later symbol until the next write or restart.
* The discontinuity flag after a frame cut onto position 0, and the locked
  frame with no symbol left by a write in the cycle of a frame start, are
  tested in ``gi_align`` at the job tag only. No top-level test writes
  ``C_TALIGN`` twice.
* When three symbols in a row are dropped the pilot-phase reference lies
  four symbols back and that symbol casts no vote. The first symbol after a
  restart votes on raw sums.
* The testbench's TPS carries no parity bits, and 7 of 17 TPS carriers of
  the team's 2K table set (22 of 68 at 8K) fall on scattered-pilot
  positions. No loss-detection time for DVB-T is specified, so
  ``dvbt_loss_2k`` checks the order of events only.

Registers and tables:

* The reserved-tone flags in ``TBL_CFLAG`` are not banked. They depend on the
  FFT size and carrier mode, which the acquisition window fixes, but a
  signal whose extended carrier mode differs from the mode loaded in the
  window keeps the reserved tones of that mode. The continual pilots are
  banked (the continual-pilot lists).
* Each continual-pilot list is its own RAM, so that a write to the list of
  the free bank never meets the walk of the other. At 32K each list fills
  half of a ``fakeram7_2048x39`` macro in 16 of its 39 bits, six macros a
  channel over the three copies. Synthesis and layout were not run on this
  change.
* The list RAMs are not reset, but every list has a written bit that reset
  clears and a write of entry 0 sets, so a list never written since reset
  reads as empty. A list of which only later entries were rewritten keeps the
  older entries beyond them. No bound checker asserts that a list access
  meets no walk of the same bank; the register block's rule alone keeps them
  apart, and the unit tests write the lists only with no traffic.
  ``cell_t2_cp_low`` and ``cell_dvbt_cp_low`` have continual pilots on
  carriers 0, 1 and 2 with symbols back to back. No test has a list out of
  order, which the walk is designed to take.
* The data-type windows of a T2 acquisition bank (``CFG_LDATA`` zero) have no
  pilot set, so at 16K and 32K, where ``N_P2`` is 1, acquisition has no pair
  of consecutive symbols with products. The fractional step and the one-time
  timing set then do not run, the FLL, sampling loop and collapse test start
  from the first locked frame, and the P2 symbols that carry L1 keep the
  whole P1 fraction error (0.42 carriers at 32K and 25 dB), which can keep L1
  from being decoded. A list common to every pilot pattern of a size does not
  exist in the project table set. No 16K or 32K top-level T2 test was run on
  this change, and the 32K T2 tests already fail before it (section 1).
* The drain that opens the table window and frees the older bank assumes that
  ``dat_room`` after a restart means every estimator slot is free and that
  every symbol leaving ``bol_chest`` reaches ``bol_cell``. A change that breaks
  either keeps the window closed until the lock timeout.
* The constellation capture holds 8,192 cells at 32K, less than a symbol.
  Firmware captures a long symbol in parts by stepping ``G_CON_K0``.
* ``EV_SIG_LOSS``, ``EV_FIFO_OVF`` and the table timeout are not covered by
  the interrupt-line tests: the first is not provoked by them, the second
  cannot be provoked at the top level, and no stimulus keeps a table owner
  busy long enough for the third.

Channel estimation, MISO and CSI:

* P2 and frame-closing symbols have no continual pilots, so in a T2
  acquisition no symbol updates the noise variance before the first data
  symbol of the locked configuration. The P2 cells of the acquisition frames,
  which carry L1, leave with the full-scale CSI. After lock a P2 symbol takes
  the estimate of the data symbols before it. The P2 pilots cannot serve,
  because the interpolator gives their own observation a weight near one.
* ``bol_trk`` forms no products between symbols of different pilot sets, so
  the first data symbol after the P2 symbols, the closing symbol and the first
  P2 symbol after a data or closing symbol have a zero CPE step and leave the
  loops unchanged. The phase that such a symbol turns is missing from
  ``trk_cpe``, which the time filter of ``bol_chest`` uses to align its
  observations. With the FLL locked the turn is small. Its effect on MER was
  not measured apart.
* With the P2 symbols tracked on their own pilots, the P2 symbols of the
  first frame lost ground against the float receiver in ``t2_fc_change_1k``
  (26.23 against 28.06 dB, before the change 27.87 against 28.15 dB; P2 over
  the run -0.67 dB against -0.28 dB) but not in ``t2_awgn_1k`` (-0.13 dB
  against -0.30 dB). The cause was not investigated.
* In T2 the integer check runs on the P2 pilots, whose pattern repeats every
  ``CFG_P2DX`` carriers, so ``CTL_CPRNG`` must stay within
  ``floor((CFG_P2DX - 1) / 2)`` (the testbench sets 1). A residual integer
  offset beyond that after P1 is not corrected. The P2 power contrast is that
  of the P2 amplitude (1.24 in power in the project's table set) against the
  1.78 of the continual pilots.
* MISO uses four Wiener taps per sign class at twice the spacing, and the
  table set's MISO banks share the SISO delay profiles, so only the lower
  banks are usable (``chest_miso_dx6_dy2_nofc``). A MISO symbol needs at
  least two columns per class. With ``CFG_P2DX`` other than Dx a continual
  pilot changes sign class between P2 and data symbols, which the CP phase of
  ``bol_trk`` sees as a step.
* The float receiver's Alamouti combiner uses the channel of each cell's own
  carrier, which limits it to about 21.5 dB with the second transmitter 24
  samples late. The MISO noise factors come from the own-class taps and were
  not checked against CSI.
* The first-frame P2 MER of ``t2_awgn_1k`` lies 3.2 dB below the float
  receiver, and only 0.45 dB of it is attributed (Design Review, section 7,
  N9).
* The symbols of a DVB-T partial frame count in the MER period and update
  the noise estimate, although the cell mapper drops them, because the
  partial range is decided after they leave the equalizer (Design Review,
  section 12, R8). A symbol between the equalizer and the cell mapper when
  ``ctl_out_en`` falls is counted and not delivered. The noise estimate also
  takes the symbols held in WAIT_L1 for the FEF phase, which the MER period
  now leaves out. No test runs these cases (found by reasoning).
* A cell with no noise estimate reads the nominal CSI of 1.0 with the invalid
  flag. Where P2 symbols carry no continual pilots, every L1 cell of the
  acquisition frames and every P2 cell of the first locked frame is such a
  cell, so a decoder that weights cells by CSI decodes the first L1 with
  equal weights whatever the channel. No low-SNR L1 decode weighted by CSI
  was run (Design Review, section 12, R7).
* The odd last data cell of a MISO symbol leaves marked as split when seven
  or more carriers lie between it and the symbol's last carrier, although its
  value is right. The unit model marks it, but no unit stimulus was checked
  to contain the case.
* A MISO configuration with a Dx of 32, outside the standard but accepted by
  the registers, wraps the six-bit class spacing to 0 (Design Review,
  section 11, W18).
* The causal noise factor of each data symbol is corrected for the restart
  of the time filter at the frame, taking the restart as the noise of one
  observation. The P2 estimate that seeds a T2 frame carries 1.02
  observations with bank 2 of the 6-carrier image, but other banks and
  amplitudes differ, and an epoch that starts after a dropped symbol is not
  modelled (equalizer specification, section 8). Only ``Dy`` 2 runs in the
  unit test.
* CSI needs ``CTL_NVSH`` of 8 or more for its accuracy. With 4 the estimate
  of a 1K symbol has a standard deviation of about 0.8 dB, and every P2
  symbol of a frame takes one such draw.
* The firmware stand-in leaves ``C_CFG_NOISE`` at zero, so the top-level
  tests take the bank factors of the table set, which hold for its equal
  continual and scattered pilot amplitudes only. A configuration with
  another amplitude ratio needs its own factors in ``C_CFG_NOISE``
  (``eq_csi_amp_ratio_8k``); no top-level test runs one. In DVB-T all
  continual pilots sit at one phase, which moves CSI by about 0.5 dB.
* CSI counts the interpolation error at the continual pilots as noise, so it
  reads low under a 0 dB echo (``csi_echo_1k``).
* The data symbols of a locked frame are windowed at the offset of the
  frame before, referred to their own frame's P1 timing, until the first
  window request of the frame takes effect (at the third data symbol in
  ``csi_echo_1k``). In the first locked frame that offset is the acquisition's, placed from the P1
  timing. Under a 0 dB echo the P1 timing wanders by about 20 samples from
  frame to frame, and a path of the first data symbols can then fall
  outside the span of the data bank. In ``csi_echo_1k`` the first two data
  symbols after lock read 12.7 dB against about 24 dB for the symbols after
  the move, as the error of the cell against the estimate times the sent
  cell (a run of that test with the channel-estimate tap of the testbench,
  ``+tap=1``), while the float receiver places every frame from its own P2
  pilots. Those cells leave with poor estimates, not only poor CSI. The
  P2 symbols, at the wider P2 bank, are not affected. An impulse response
  taken from a P2 symbol of the locked configuration, or a frame timing that
  keeps the window offset from one P1 to the next, would place the window
  before the data symbols. Neither is built, because both change the
  tracking and frame timing units and the scheduler's budget.
* At 1K a symbol has about 18 continual pilots, and the mean CSI of symbols
  3 to 8 after a restart spreads from -0.75 to +1.02 dB over seeds of the
  float receiver (``eq_csi_wiener_1k``). Only the first symbol after a
  restart is marked invalid; the following ones rest on 18 to 54 pilots and
  are not marked.
* In DVB-T, ``dvbt_talign_move_2k`` counted 1,769 TPS cells in 116 symbols
  of the L1 port and 10 data cells of the first locked symbol at full-scale
  CSI before CSI became binary16 with its invalid flag; no DVB-T test checks
  the CSI of TPS cells.
* After a restart, symbols of the old generation may take the factor of a
  newly loaded bank. They no longer update the noise estimate or the MER
  sets and are dropped by the cell mapper, so the factor reaches no output.
  A factor written as a sign-extended coefficient becomes 0 (every cell then
  reads 1.0 marked CSI invalid) or is clamped to 1.0, and factors cannot be
  read back.

Scheduling and implementation:

* The FFT scheduler applies earliest-deadline-first within each memory set. A
  small job preempts a large one whatever their deadlines.
* A data job of a channel must not start before the previous one has
  unloaded, which the scheduler meets because a channel's data jobs share one
  memory set.
* Several paths meet 400 MHz only after repair in layout (Bolero-DEMOD
  Implementation, section 4.3).

Verification:

* ``csr_regs_rinit`` fails when the accesses before its constellation-capture
  checks are shifted by a few cycles: the check that a byte-0 control write
  one cycle before a symbol's first carrier does not cancel that capture then
  sees the capture cancelled (``G_CON_STAT`` SEQ one short, DONE low), with
  the random initial state only. Adding two table reads to the list of
  refused accesses was enough to provoke it, so the list checks were placed
  after the capture tests. The cause was not found.
* The unit tests of the equalizer still give P2 symbols continual pilots,
  which the classifier no longer produces, so they test the equalizer on a
  class pattern that the block does not generate.
* ``gi_spphase_echo`` and its Verilator variant read the continual-pilot
  lists from ``build/tables``, which ``make tables`` writes. Run through
  ``dv/run_tests.py`` without it, the first fails as it should, but the
  Verilator variant passes on lists that were never read, because its
  unread memory reads as zero rather than X and the check looks for X.

5 Continuous Integration
========================

``.ci/run`` must finish within 60 minutes on two cores (``taskset -c 0,1
bash .ci/run`` with ``CI=true`` and an empty ``HOME``), with 15 minutes on
eight cores as the aim. On the release before this one it took 48 minutes on
eight cores, with the tests' own run times summing to 316 minutes.

The runner takes its job count from the processors it may use, so two cores
run two tests at once. Single-channel tests run on the ``NCH=1`` build, the
float receiver's resampler and tuner-gain model run several times faster
with the same figures, and the top-level tests that repeat a case of the CI
suite, the 8K run and the 25 Verilator repeats of unit tests moved to the
full suite (verification plan, section 5.8).

The two-core time was not measured: the hour that ``taskset -c 0,1 bash
.ci/run`` takes was not left. On 2026-12-21 ``.ci/run`` ran from a clean
clone with ``CI=true``, an empty ``HOME`` and no standard input on eight
cores. On the release's final commit it took 12 minutes 41 seconds, 201
tests passed and none failed, and 9 known-issue tests failed as listed. It
used 89 minutes of user and 3 minutes of system processor time, the tests'
own processor time summing to 90.3 minutes (``dv/results.txt`` gives each).
Divided over two cores, with lint and the elaboration check (about 1.3
minutes) run one build at a time ahead of the tests, that estimates
``.ci/run`` at about 47 minutes on two cores, within the 60-minute limit.
The estimate assumes both cores stay busy to the end, which longest-first
ordering makes likely but does not ensure. The 15-minute aim on eight cores
is met. A run on the commit before the last five top-level tests left the
CI suite took 17 minutes 44 seconds and 123.8 minutes of test processor
time.

Three savings were found and not made. Every top-level run spends its first
frame before a P1 can be detected, because the transmitter starts with the
P1 of frame 0 at the first sample and the detector needs 4,095 samples of
history. That is 3.25 ms of the 17.74 ms of ``t2_awgn_1k``, about 18 % of
every 1K test, and removing it changes the stimulus and every figure. The
unit testbenches compile at every run in the default simulator. A
side-by-side comparison of the simulator settings on a loaded machine gave
the default setting 9 to 28 % less processor time than the compiled binary
on ``t2_awgn_1k`` (``tools/README.rst``), against the earlier comparison that
chose the compiled binary; it should be repeated on a quiet two-core
machine.
