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
   * - ``t2_mer_noiseless_2k``
     - Noiseless MER data 37.36 dB, P2 36.54 dB, closing 38.46 dB against 40
       dB, against 36.65, 34.85 and 37.07 dB with the blind IQ loop alone.
       The image mode of the IQ loop (architecture, section 6.4) starts at
       lock, so the acquisition P2 symbols and the first symbols after lock
       keep the image that the blind loop leaves at a zero offset, 38.5 dB
       below the signal at the front-end tap before lock. The start shift of
       5 at 2K, which bounds the jitter of the loop, removes it with a time
       constant of 32 data symbols (four frames), while the test checks two
       frames after lock. The image at the front-end tap reaches 43.4 dB at
       the end of the run. A start shift of 3 gave 39.01, 37.50 and 43.46
       dB and an image of about 50 dB within 5 ms of lock, but made
       ``t2_mer_noiseless_1k`` 1.0 dB worse on data. The centre carriers 845
       to 859 reach 32.23 dB (P2) and 35.67 dB (data) against 36.60 and
       37.38 dB on the other carriers.
   * - ``p1_sfn_1024``
     - A 0 dB echo at 1,024 samples spreads the frame timing and biases the
       fraction. 81 of 100 found against 95 (float model 81).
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
       moves 159 samples the 256-sample data bank (capped by the P2 bank
       pairing) cannot hold the 300-sample spread. The float receiver finds
       every P1, 158 to 190 samples after the sent one, since it runs at the
       firmware's detection threshold, but its MER over the common symbols is
       -6.79 dB (P2) and -8.41 dB (data), so there is no useful comparison.
   * - ``echo_past_guard_1k``
     - Locks late, at 26.7 ms (first data cell in frame 8, seven frames after
       the first P1), and runs to the watchdog with two of the three frames
       needed. The 144-sample 0 dB pair lies at 90 percent of the half-span of
       the widest P2 bank that fits P2DX 6 and outside the 128-sample data
       bank paired with it, and the acquisition P2 symbols of frame 6 do not
       follow the sent ones. Data MER -0.53 dB, 0.66 dB below the float
       receiver, P2 0.75 dB against -5.94 dB (``make test SUITE=full
       TEST=echo_past_guard_1k``). The same run on the RTL before the window
       base of the guard-interval unit (section 4.3.1) gave data -0.17 dB,
       0.30 dB below the receiver. The windows of the first locked frame lie
       3 samples earlier and those of the next frame's P2 and first two data
       symbols 8 samples earlier than on that RTL, at the place that both
       reach after the first window request. The data cells of both runs lie
       near 0 dB and differ by up to 4 dB from symbol to symbol, so the change
       over 16 symbols was not told apart from that spread, and it was not
       looked into further. An earlier run did not lock (L1-port MER -8.5 dB,
       float receiver P2 1.9 dB).
   * - ``cw_p1_band_1k``
     - No lock with a CW at signal power in the P1 band: every L1 decode
       implausible at an L1 port MER of 9.2 dB. A later run of the same seed
       (19) locked at 13.71 ms, but its cells do not follow the sent ones (median 2.9 dB, P2 on the L1 port 2.77
       dB). The requirements give no CW level. At the firmware's detection threshold the float receiver finds
       and decodes all six P1s, but decodes L1 with a guard of 384 samples
       against 128, so its MER (-7.78 dB P2, -11.12 dB data) gives no
       comparison.
   * - ``csi_echo_1k``
     - Mean CSI -0.39 dB (P2) and -0.51 dB (data) from the receiver's channel
       SNR on a 0 dB echo at 32 samples against 0.5 dB (``make test
       SUITE=full TEST=csi_echo_1k``). The base of this release gave -0.39
       and -0.58 dB before the cells of estimates of fewer than
       ``2^CTL_NVSH`` pilots were marked, which leaves the data of the first
       locked frame out of the figure, and an earlier commit -0.41 and
       -0.66 dB. The first locked frame keeps the window of the last
       acquisition frame, which on the RTL measured was placed from that
       frame's P1 timing, because no window request comes before the first
       impulse response of the locked configuration. The acquisition windows
       now follow the guard-interval grid, and the test was not rerun on
       that change. On an earlier RTL that timing lay 29 samples
       from the midpoint of the paths, one path lay outside the span of bank
       1, the first two data symbols after lock had poor estimates and cells
       (cell MER 7.7 and 7.9 dB against 11.2 and 10.9 dB for the float
       receiver), and the CSI of the second read -13.4 dB on the residuals of
       the first. The window moves at the third data symbol, where the noise
       estimate restarts. The residuals of the first locked frame stay in the
       running average, and the rest of the shortfall is the interpolation
       error of bank 1 at the continual pilots, which the noise factor does
       not remove.
   * - ``gi_metric_t2_echo_248_2k_seed6``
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
   * - ``dvbt_echo_8k``
     - The block finds FFT 8192 and guard 1,024, decodes TPS and locks at
       137.1 ms with data MER 10.12 dB over 69 symbols, but the float
       receiver's run rule finds no guard under the 0 dB echo, so there is
       no comparison and the test fails (``make test SUITE=full
       TEST=dvbt_echo_8k`` on commit 7328380).
   * - ``miso_noiseless_1k``
     - Noiseless MISO MER P2 38.75 dB against 40 dB, with data 42.31 dB and
       closing 43.61 dB meeting it, in the run made after the centre-carrier
       correction took in the acquisition frames (first-frame P2 32.95 dB).
       An earlier run gave P2 36.7 dB, data 29.5 dB and closing 39.2 dB, for
       the reason below, and which change moved the data figure was not
       looked into. The acquisition window places the first path 59 samples in, not
       CTL_WADV (32), so data symbols 8 to 11 of the first frame of the data
       bank, unloaded before the first window move, get H1 6.6 % low from the
       narrow MISO bank (gain 1.06 to 1.07, MER 20 to 21.5 dB) and acquisition
       P2 loses 4 to 6 dB in the band-edge eighths.
   * - ``miso_awgn_32k``
     - The float receiver finds no P1 with the second transmitter 768 samples
       late, so no comparison. The block locks (P2, data, closing 17.16, 19.49,
       17.22 dB). The float receiver then searched at a threshold of 0.6, not
       the firmware's 0.25, and the run was not repeated since.
   * - ``miso_late_tx2_1k``
     - Second transmitter 92 samples late: window ends at -108 samples against
       -42 and MER P2, data, closing 3.2, 2.5, 1.5 dB (float receiver 1.3, 1.5,
       1.2 dB). The window moves (0, -28, -37 and on) fit the second
       transmitter lying past the 170-sample span of a class job from the
       acquisition window and its alias being taken as the first path, not
       confirmed tap by tap.
   * - ``echo_inside_guard_32k``
     - No lock in 81.5 M cycles: guard found at 123.6 ms, EV_LOSS at 144.4 ms,
       P1s of the 0 dB echo at 4,088 samples seldom detected. Float receiver
       finds no P1. It then searched at a threshold of 0.6, not the
       firmware's 0.25, and the run was not repeated since.
   * - ``echo_past_guard_32k``
     - No lock in 81.5 M cycles: guard found at 135.9 ms, EV_LOSS at 156.6 ms.
       Float receiver finds no P1. It then searched at a threshold of 0.6,
       not the firmware's 0.25, and the run was not repeated since.
   * - ``sfn_pre_echo_32k``
     - Run with its stimulus on the default build by ``make test
       TEST=sfn_pre_echo FFT=32K SEED=7`` (RTL of commit ``be04f16``): guard found
       at 77.55 ms, 56.4 ms after the first P1, lock only at 163.79 ms, one
       frame delivered of the three needed before the watchdog at 203.84
       ms, P2 MER 6.78 dB and data 6.27 dB, first data cell 7 frames after
       the first P1. The float receiver finds no P1 under the 300-sample 0
       dB pre-echo, so there is no comparison. It then searched at a
       threshold of 0.6, not the firmware's 0.25, and the run was not
       repeated since.
   * - ``t2_awgn_32k``
     - Passes with the guard decided on the P2 symbol of the frame after the
       first P1 (``python3 dv/top/run_top.py --test t2_awgn_32k --fft 32K
       --seed 1 --build NCH=1``, on the RTL of the commit that added the
       decision, before its tail was narrowed to the longest guard, which
       does not change a decision whose tail is low, as at 1/8). The first data cell came three frames after
       the first P1, lock at 82.2 ms, where the run of twelve hits gave five
       frames and lock at 123.0 ms. Data MER 23.29 dB, 0.98 dB below the
       float receiver (24.27 dB), against 23.51 and 0.74 dB before. P2 MER
       13.23 dB over five symbols against 23.56 dB of the float receiver,
       against 23.49 dB before. The P2 symbol of frame 2, on which the guard
       was decided, is now windowed from the ring before the fractional
       step and keeps the whole P1 fraction error (-0.0060 spacings, 0.19
       carriers), at 6.58 dB. Before the change the guard was found long
       after that frame's P2 symbol had left the ring. Firmware waits for
       ``EV_L1_READY`` and decoded L1 from the next frame's P2 symbol.
   * - ``sync_50ppm_plus_32k``
     - No lock. The guard metric now
       correlates at lags ``N - 2`` to ``N + 2`` at 32K and finds the guard
       at 50 and 60 ppm in its unit cases (guard-interval unit, sections 3.4
       and 6). The one top-level run since, on the RTL that started the
       sampling loop from the integer lag, ran to the testbench watchdog at
       203.8 ms. The guard was found (``EV_GI_FOUND`` at 77.5 ms, 56.4 ms
       after the first P1 at 21.1 ms) and the CP check passed at 85.8 ms,
       but the P2 symbols on the L1 port reached -5.70 dB over 6 symbols,
       no L1 was ready, the channel never locked and lost the signal at
       195.6 ms. The float receiver reached 23.55 dB on the same P2 symbols.
       The cause was not looked into. The P2 symbols windowed before the
       fractional step, which has no symbol pair in a 32K acquisition
       (design review, section 12, R2), are one candidate. On that RTL the
       guard-correlation step took no beat at 50 ppm, because it read the
       lag-``N`` sum (design review, section 13, R1). It now reads each
       sample's best-lag sum and is made when the guard is found, and this
       test was not run again. Lock, MER and the three-frame target are not
       met.
   * - ``sync_50ppm_minus_32k``
     - Not run. The guard search covers 85 ppm at 32K by computation and
       found the guard at -60 ppm in its unit case, as for
       ``sync_50ppm_plus_32k``.
   * - ``csi_causal_dy4_1k``
     - Mean CSI -1.64 dB (P2) and -1.09 dB (data) from the receiver's
       per-cell SNR against 0.5 dB (``make test SUITE=full
       TEST=csi_causal_dy4_1k``). The base of this release gave -1.64 and
       -1.03 dB before the cells of estimates of fewer than ``2^CTL_NVSH``
       pilots were marked, against -0.59 and -0.55 dB on an earlier commit.
       That regression was not traced to its commit. The cause is that of
       ``csi_causal_1k``. The timing loop starts 3.4 ppm off at lock, and at
       ``Dy`` 4 the causal recursion follows the drift 12 symbols late, so
       the slope error of the estimate grows to 99 mrad at the band edge over
       the first locked frame. At its end the estimate error of the delivered
       data cells is -21.6 dB of unit power, -24.3 dB with the fitted slope
       removed, at a per-cell SNR of 25 dB.
   * - ``csi_high_snr_1k``
     - At 45 dB SNR the binary16 CSI no longer saturates and no cell is at
       full scale, but mean CSI reads 2.94 dB (P2) and 2.98 dB (data) below
       the channel's per-cell SNR (44.92 and 45.03 dB) against 0.5 dB. The
       interface and equalizer specifications (sections 3.1 and 3.7) define
       CSI as the channel's SNR, so that stays the reference. The block's
       own implementation noise enters the continual-pilot residuals, and
       CSI follows the SNR of the delivered cells instead, +0.33 dB (P2,
       41.65 dB) and +0.12 dB (data, 41.94 dB) from it. At 25 dB
       (``csi_awgn_1k``) CSI meets the channel's SNR (+0.30 and +0.05 dB) and
       lies +2.36 and +1.04 dB above the delivered cells, so the delivered
       cells are no reference there. Meeting the figure
       needs either a noise estimate that leaves the block's own noise out
       or a specification of CSI as the SNR of the delivered cell, which the
       architecture review decides.
   * - ``t2_mer_noiseless_16k``
     - Run on the RTL before this release's changes: data 42.8 dB and closing
       43.4 dB meet 40 dB, P2 30.2 dB misses it (the first P2 28.4 dB). The
       float receiver decides guard 2,432 against the 2,048 sent. Not run on
       the decision on the P2 guard, with which the float receiver decides
       2,048 in ``t2_awgn_16k``.
   * - ``t2_awgn_16k_max16k``
     - As ``t2_awgn_16k`` on the MAX_FFT 16K build, on the RTL before this
       release's changes, where the float receiver decided guard 2,432
       against the 2,048 sent. Not run on the decision on the P2 guard, with
       which ``t2_awgn_16k`` passes.
   * - ``gi_metric_t2_frames_16k_m60``
     - Fails since the filter length is held until the decision on the P2
       guard (guard-interval unit specification, section 3.5). The case has
       no decoded P1, so the length is held to its end. The design and the
       model differ at evaluation 23 of hypothesis 5 (1/32): the design's
       peak is the first sample of the period and 1,321 samples before the
       model's (``q`` 3,591 against 3,649). The evaluations are served 16
       cycles each at a sample gap of 26 cycles, so the first samples of a
       period may still see ``rho`` from before the previous evaluation in
       the design while the model takes the new one at once. That cause
       was not confirmed cycle by cycle. The guard, ``q`` and offset found
       are those of the earlier runs (1/4, 0.881, +0.852).
   * - ``sync_50ppm_plus_16k``
     - The channel locks at 41.9 ms, the first data cell leaves 3 frames
       after the first P1, and every L1 decode is right. Data MER is 23.21
       dB against the genie receiver's 24.04 dB over 8 symbols (-0.83 dB
       against 0.5 dB). The same run on the commit before the steps of the
       sampling pull-in from single pairs gave 22.76 dB (-1.28 dB). The
       timing step is -43.87 ppm at lock, where the start of the sampling
       loop from the guard lag left it, and -50.43 ppm at the end. A frame
       has one P2 symbol, so the first pair is the first pair of data
       symbols of the locked frame, and the data symbols before its step
       keep about 6 ppm. P2 MER on the L1 port is 10.32 dB against 22.95
       dB over 4 symbols, the first at 4.56 dB, on both commits. Neither
       shortfall was split further by symbol.
   * - ``sync_50ppm_minus_16k``
     - As ``sync_50ppm_plus_16k`` with the signs turned. Data MER 23.15 dB
       against 24.04 dB (-0.88 dB), and 22.77 dB (-1.27 dB) on the commit
       before the steps from single pairs. Timing step +43.87 ppm at lock
       and +49.94 ppm at the end. P2 MER 9.32 dB against 22.95 dB, the
       first at 3.51 dB.
   * - ``p1_level_step_1k``
     - At 80 dB SNR with the tuner gain fixed and the level stepped by 6 dB
       at three P1s, no locked symbol lies below the 40 dB noiseless MER
       since the DC gear of the front end ends at lock (bol_adc ADC Front
       End, section 2.2). The lowest symbol is 43.06 dB, P2 41.41 dB and
       data 44.85 dB (``make test TEST=p1_level_step_1k``). The test fails
       because the float receiver's P1 detections at frames 8 and 12, where
       the level falls, lie 138 and 144 samples after the sent P1, beyond
       the 128 samples allowed. Its detector follows bol_p1 P1 Detector and
       Decoder (section 2.2), whose metric is divided by the energy
       of the last 2,590 samples. The louder samples ahead of the P1 stay in
       that energy over the rising edge and the start of the plateau, so the
       region above half the peak starts 260 and 276 samples late and its
       centre 138 and 144 samples late. The block counts ``EV_P1_MISS`` at the
       same two frames and keeps lock. Its own P1 timing there was not read. The float receiver now gates its
       detections at lock as the flywheel does and runs these two frames
       from the prediction, so its MER over the common symbols is 54.65 dB
       (P2) and 55.12 dB (data) against 2.32 and 2.69 dB before. The
       tolerance of 128 samples was left as it is.
   * - ``csi_causal_1k``
     - Mean CSI -1.54 dB (P2) and -1.01 dB (data) from the receiver's
       per-cell SNR in causal time-filter mode, against 0.5 dB, with MER
       within 0.1 dB of the float receiver (``make test SUITE=full
       TEST=csi_causal_1k``). The data figure was -1.26 dB before the cells
       of estimates of fewer than ``2^CTL_NVSH`` pilots were marked. The
       timing loop starts 3 ppm off at lock, and the causal recursion follows
       the drift ``(2^CFG_ALPHA - 1) Dy`` symbols late. Read from the cell and
       transmit files, the estimate of the first locked frame carried a phase
       slope that grew to 55 mrad at the band edge, and its error reached 0.4
       of the noise, against 0.07 with the slope removed. The continual-pilot
       residuals count that error as noise, and the running average carries
       it into the next frame and its P2 symbols (equalizer specification,
       section 3.7). The noise factors are not at fault. The equalizer cannot
       tell the lag from noise in its residuals. A causal recursion that is
       turned by the timing drift the tracking unit measures, or a noise
       estimate that removes a fitted slope from the residuals of each
       symbol, would remove it. Neither is built.
   * - ``echo0db_first_lock_1k``
     - T2 1K, guard 64, a static 0 dB pair 30 samples apart at 40 dB. The
       P2 symbols of acquisition frames 2 and 3 leave the L1 port 5.91 to
       7.12 dB below the float receiver in MER weighted by the channel
       power, against 6 dB, and frames 4 to 8 1.9 to 3.3 dB below. Their
       windows lie on the grid, which the probe leaves within its dead band
       of ``N_G / 16`` (offset 0 in the acquisition frames against -3 from
       the data impulse responses, in ``run_top.py --trace-woff``), so both
       paths lie in the guard with 14 samples to spare and the shortfall is
       not the window's. The first probed frame of
       ``echo6db_first_lock_38_1k`` falls 5.90 dB short with its window 2
       samples from the path midpoint, and the DVB-T TPS symbols after the
       pilot-phase confirmation fell up to 6.0 dB short with no echo
       (``dvbt_echo6db_first_2k``), so the first symbols of an acquisition
       carry a shortfall of the block's own, whose cause was not looked
       into. The data symbols of the first two locked frames keep within
       4.0 dB, and seeds 1, 3 to 8 and 101 keep every symbol within the
       margin.
   * - ``dvbt_echo6db_first_2k_seed49``
     - DVB-T 2K, guard 64, a static -6 dB echo 40 samples after the first
       path at 40 dB. The TPS symbol between the confirmation of the pilot
       phase and the first window request (sent symbol 24 of frame 0) keeps
       the window on the guard-interval peak, 20 samples before the place
       that the request gives, so the echo lies about 8 samples past the
       guard. It leaves the L1 port 10.42 dB below the float receiver in
       weighted MER, against 6 dB, and the next two 6.02 and 6.16 dB below.
       Seed 50 gave 10.39 dB, and seed 48 (``dvbt_echo6db_first_2k``, window
       16 samples early) 5.58 dB. The data symbols of the first locked frame
       carry the requested offset and keep within 2.1 dB. Without the echo
       the TPS symbols after the confirmation still fell up to 6.02 dB (seed
       48) and 5.51 dB (seed 49) short, so the margin also holds a start-up
       shortfall of the block's own, whose cause was not looked into.
   * - ``sync_50ppm_first_frames_1k``
     - T2 1K at 80 dB, 50 ppm and 20.354 carrier spacings, loop shifts 2, 6,
       2, 6. Every data and closing symbol of the first two locked frames
       leaves 13.1 to 15.1 dB below the genie receiver (40.1 to 41.6 dB
       against 54.6 to 55.9 dB), against 0.5 dB. The timing step is -49.44
       ppm at lock, and the first symbols are no lower than the later ones,
       so the shortfall is the block's own error floor in this setting,
       whose cause was not investigated. The requirement names no SNR.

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
     - Met at 1K (data 45.66, closing 45.77, P2 43.91 dB, the first frame's
       P2 39.30 dB, ``t2_mer_noiseless_1k``) and 8K (data 48.32, closing
       49.15, P2 44.27 dB, the first frame's P2 39.22 dB,
       ``t2_mer_noiseless_8k``) with the refinement of the fractional step
       from a pair (bol_trk Tracking, section 3.6.1), and at 4K (data
       44.02, closing 43.53, P2 41.44 dB, the first frame's P2 39.07 dB,
       ``t2_mer_noiseless_4k``) on the RTL before the image mode of the IQ
       loop and before that refinement. In all three the P2 symbols of the
       frame in which windows start are rotated by the fractional step. The
       centre carriers reach 32.94 dB (1K), 30.51 dB (4K) and 21.49 dB (8K)
       on P2.
       2K misses on every type (data 37.36, P2 36.54, closing 38.46 dB,
       ``t2_mer_noiseless_2k``), limited by the image that the blind IQ loop
       leaves until the image mode after lock has removed it. At 32K a noiseless run delivered P2 and
       data cells after the fix of the guard decision but did not finish, and
       16K was not run. DVB-T 2K reaches 41.5 dB (``dvbt_mer_noiseless_2k``).
       MISO misses at 1K (``miso_noiseless_1k``).
   * - MER within 0.2 dB of the float receiver at 25 dB SNR with a 0 dB echo
       in the guard
     - Both met at 1K on a 32-sample echo (P2 -0.11 dB, data -0.17 dB,
       ``make test TEST=t2_mer_echo_1k``), against a float receiver that
       places every frame's window from that frame's paths. Just inside the
       guard both are met (P2 and data +0.07 dB, ``make test SUITE=full
       TEST=echo_inside_guard_1k``). A 0 dB pre-echo passes
       (``sfn_pre_echo_1k``). Just past the guard the block locks late at 1K
       and misses the frame count (``echo_past_guard_1k``), and does not lock
       at 32K.
       DVB-T 2K misses by 0.37 dB (``dvbt_echo_2k``, not run again).
   * - MER within 0.2 dB of the float receiver at 25 dB SNR on AWGN (the
       top-level test plan's figure)
     - Data meets it at 1K (-0.06 dB, ``t2_awgn_1k``), 4K (-0.06 dB, not run
       on the ring rotation) and 8K
       (-0.02 dB, ``t2_awgn_8k``) and misses at 2K by 0.01 dB (-0.21 dB,
       ``t2_awgn_2k``). P2 meets it at 1K (-0.03 dB), 4K (-0.20 dB, not run
       on the ring rotation) and 8K
       (-0.05 dB, with the first frame's P2 symbols at 22.86 dB against
       22.98 dB) and misses at 2K (-0.24 dB). These T2 tests print the figures and do
       not check them. DVB-T 2K meets it at guard 1/32 (-0.11 dB,
       ``dvbt_awgn_2k_g32``) and beside a T2 channel (``t2_dvbt_chan2``);
       guard 1/4 was not run again.
   * - P1 in 99 of 100 frames at 0 dB, AWGN
     - Met in the P1 unit testbench (``p1_awgn``, 100 of 100; ``p1_edge_pos``
       and ``p1_edge_neg``, 100 of 100 at plus and minus 64.48 spacings). At
       the top level the four ``p1_edge_*_1k`` tests lock and deliver data.
   * - P1 in 95 of 100 frames on the 0 dB SFN channel
     - Met at 300 and 512 samples with a random echo phase: 98 at a
       300-sample echo (``p1_sfn_300``), 98 at 512 (``p1_sfn_512``), 100 and
       98 over four more seeds (``p1_sfn_300_sweep``, ``p1_sfn_512_sweep``),
       against 100 and 98 in the float model. Not met at 1,024 samples, 81
       of 100 (``p1_sfn_1024``, float model 81). At the top level the 2K
       channel locks at 24.2 ms but its data cells go wrong
       (``p1_sfn_top_2k``).
   * - 50 ppm and 20 carrier spacings, MER within 0.5 dB of a genie receiver,
       first data cell within three frames
     - Met at 1K at 25 dB SNR: 0.10 and 0.08 dB below the genie receiver
       at +50 and -50 ppm, first data cell two frames after the first P1,
       timing step -61.26 and +49.69 ppm at lock and -50.76 and +50.35 ppm
       at the end (``sync_50ppm_plus_1k``, ``sync_50ppm_minus_1k``). These
       tests have eight P2 symbols a frame. With two, at 30 dB, the data
       reached 29.10 dB against 29.22 dB (``sync_50ppm_first_1k``), and at
       80 dB every data symbol of the first two locked frames lay 13.1 to
       15.1 dB below the genie receiver, with a timing step of -49.44 ppm at
       lock, the block's error floor in that setting
       (``sync_50ppm_first_frames_1k``, section 1). Not met at
       16K: 0.83 and 0.88 dB below the genie receiver, first data cell 3
       frames after the first P1 (``sync_50ppm_plus_16k``,
       ``sync_50ppm_minus_16k``). Not
       measured at 32K. The guard
       decision there now correlates at lags around ``N`` and finds the
       guard at plus and minus 60 ppm in the unit cases
       (``gi_metric_t2_frames_*_p60`` and ``*_m60``). The one top-level run
       at 32K since found the guard 56.4 ms after the first P1 but never
       locked, with its P2 symbols at -5.70 dB (``sync_50ppm_plus_32k``). It
       was not run on the decision on the P2 guard, which in
       ``t2_awgn_32k`` brought the first data cell to three frames after
       the first P1 without a sampling offset, and which decided the guard
       at plus and minus 60 ppm in its unit cases
       (``gi_metric_t2_p2_*_p60`` and ``*_m60``).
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
     - Not measured over the CI suite. Partial runs of ``make coverage``
       (``dv/coverage.py``) on the RTL of commit ee8cccf gave 97.4 % of lines
       and 93.7 % of branches over the files that their tests compiled
       (verification plan, section 6.9). No top-level, CSR or transform test
       gave data, so the top level, ``bol_csr`` and ``bol_fft`` were not
       measured, and the ``p1``, ``adc``, ``trk``, ``eq`` and ``chest`` lists
       ran in part. ``eq`` (84.4 %) and ``chest`` (89.6 %) were below 90 % of
       branches because the tests that drive the missing arms did not run,
       and the RAM wrapper (87.5 %) because no access passed its depth. The
       run is not in CI because of its run time.
   * - Mutants
     - 30 rows. Every row but the waived M01 was run alone on an earlier
       commit of this release line against the test that the table names,
       or by its proof (``python3 dv/mutants/run.py --ids``). 25 are
       killed, and M12, M13 and M30 are proved equivalent. M18 was proved
       equivalent on an earlier commit, and its proof reached the one-hour
       limit on commit be04f16, so it has no verdict on this RTL. Rows
       outside CI were not run again on the last RTL changes (Bolero-DEMOD
       Mutants, section 2). M16 survives ``fft_sqnr_1k`` and
       ``fft_sqnr_1k_random_init`` in the event simulator, because its
       mutated bit lies past the range of a word, and is killed by
       ``fft_sqnr_1k_verilator``. The other transform tests were not run on
       it. The rows of the units whose own tests pass (cell, csr, ctl, fft,
       rsmp and trk) run in CI from ``dv/mutants/tests.txt``, 12 entries in
       97 processor-seconds. M01 does not run, and M13's proof takes 15
       minutes, so it is not in CI. The rows of chest, eq, gi and p1 are not
       in CI, because those units have tests listed in section 1.
   * - ``make pnr``
     - Every unit laid out with no violation and proved equal to its RTL,
       but not on one commit: the six units changed in this release on the
       commits of the implementation document (section 4.4), each holding
       the unit's RTL of this release, and the other five on ``6e24815``,
       whose RTL of those units is unchanged. The target as a whole was not
       run. The gate-level top-level test and the start from X are not
       run.
   * - ``make synth`` of the full-size design
     - Met by the estimate with 31 ps to spare (1,114,207 cells, 1.35 mm2,
       ``make synth``) on the RTL with the guard search at lags around ``N``
       (commit d183da6). Before repair the worst path is in the guard metric
       of ``bol_gi`` (-405.6 ps, ``ev_h_q`` to ``ev_now_ok_q``). The earlier run, before the lag search, had the FLL
       gain of ``bol_trk`` worst (-332 ps), then the CPE pipeline of
       ``bol_trk`` (-268 ps), the data-delay write data of ``bol_chest``
       (-251 ps) and the correlator multiply of ``bol_p1`` (-246 ps), and
       counted 22 copies of a 256 by 16-bit array in flops in ``bol_chest``,
       about 23 % of the gates by its own rough count. Not run on this
       release's RTL. ``make synth-unit UNIT=gi`` on it foretells a miss of
       186 to 291 ps (implementation document, section 4.2), so the
       full-size estimate is expected to miss too, although the unit's
       layout meets setup at both corners.

3 Features Not Built or Not Tested at the Top Level
===================================================

The following are not built:

* Erasure or a notch of the carriers next to a CW tone.
* Cover points of a test plan (covergroups), beyond the two covergroups of
  the top-level testbench for the acquisition states and the cell tags
  (verification plan, section 6.9), which no test checks against a goal.

The following are built but not tested at the top level: the post-FFT table
window in acquisition beyond ``blind_size_1k``, a second P1 of another size
during acquisition, the drain that frees a configuration bank in acquisition,
the DVB-T pilot phase under a 0 dB echo (tested in ``gi_spphase_echo`` only),
the P1 carry of the guard decision (the top-level tests find the guard
before the second P1), and the sampling pull-in at 32K.

The continual-pilot lists were run at the top level at 1K (``t2_awgn_1k``,
``t2_pp_change_1k``, ``t2_fc_change_1k``, ``t2_mer_noiseless_1k``,
``miso_switch_1k``, ``csi_awgn_1k``), at 8K (``t2_pp_change_8k``) and in
DVB-T at 2K (``dvbt_awgn_2k_g32``). No test of 16K or 32K, of the extended
carrier mode or of a MISO acquisition on the P2 pilots (``miso_awgn_1k``) was
run on this change, so whether the P2-pilot integer check cures the MISO
failure of section 1 is not known.

4 Limitations and Weaknesses
============================

The points below were found by reasoning, review or probing and have no
failing test of their own.

Front end and acquisition:

* With a FEF part after every two T2 frames (1K, guard 1/16, seven symbols a
  frame, one hypothesis) the guard is found in the first pair of frames for
  344 of the 350 signals of ``python3 dv/unit/gi/fef_sweep.py`` and in the
  second pair for the other 6 (guard-interval unit specification, section
  6), which were not looked into. Every FEF part still ends the run, and
  ``L`` shrinks at that and at each low evaluation inside the FEF part. In
  the top-level test ``gi_fef_carry_1k`` ``L`` was 32 when the guard was
  found in the first pair. Before the change ``L`` reached 16 at the second
  FEF part of that test. There the plateau (49 samples) is wider than the
  carry window of ``N_G / 2`` (32 samples), a plateau that spans a period
  boundary gives one peak for two symbols, and noise peaks inside a P1
  reached ``q`` 0.51 to 0.62, above the threshold of 0x800. A signal whose
  first pair is lost can meet these in the pairs after it.
* A shortened filter widens the carry window of the guard metric, so at 8K
  1/4 it overlaps the window of the expected position, and a peak there is
  taken as a carry when a P1 detection confirms it. No metric unit case
  runs an 8K signal across a P1, and whether a top-level test does so with
  a shortened filter was not checked.
* A noiseless 1K T2 channel with ``CFG_FC`` set and ``CFG_LDATA`` 1 (the
  closing symbol alone) gave P2 MER 39.84 dB against 40 dB, with the closing
  symbol at 41.28 dB, in one run by hand (``python3 dv/top/run_top.py --test
  t2_mer_noiseless_1k --fft 1K --seed 1 --build NCH=1 --ldata 1``). No test
  of the suites runs this frame length, and the cause was not looked into.
* An ADC reset shorter than the presence timeout is simulated at the unit
  level only (``adc_fifo_short_rst``), where ``adc_sig_present`` is checked.
  The top-level ADC reset test (``t2_reset_adc_1k``) holds the reset for
  4,000 core cycles, so ``EV_SIG_LOSS`` and re-acquisition after a short
  reset are not simulated through ``bol_ctl``.
* At a zero carrier offset the blind DC and IQ loops converge to the
  signal's own line at DC and its own improperness (image 36.5 dB below the
  signal at 2K). No loop bandwidth removes either. The centre-carrier
  correction after the transform removes the line from every frame, and the
  image mode of the IQ loop removes the image, but only from lock on. The
  acquisition frames, and the first frames after lock at the start shift
  that bounds the jitter, keep the image of the blind loop.
* The image report is turned by the derotator phase at the time of the
  report, not at the time of the symbol's samples. The frequency gate,
  narrowed with the elementary rate and at 1K, bounds the error of the turn
  to 23.1 degrees at guard 1/4 by computation, with a delay of five symbol
  periods at 2K and above and eight at 1K that is estimated from the data
  delay and not measured (architecture, section 6.4). ``chest_image_gate_1m7``
  checks the gate bit at the 1.7 MHz rate, and ``adc_img_turn`` runs the IQ
  loop on reports five blocks late turned by 23.1 and by 114 degrees. No
  test runs eight reports late at 1K, and none runs a derotator frequency
  near the gate, where the mode can change with every report and the gear
  restart at every entry.
* The frequency gate reads the derotator word from bits 31:0 of the status
  word of ``bol_rsmp``, so a change of that status layout changes the gate.
* No unit test covers a restart during the pair walk or the release of
  symbols at a restart in ``bol_chest_image``, and no unit test measures a
  DVB-T symbol. The top-level tests with a restart (``t2_reset_adc_1k``) and
  DVB-T (``dvbt_awgn_2k_g32``) run at 25 and 30 dB SNR, where the image is
  far below the noise, so they show that nothing breaks but not the image.
* The noise of one report grows as ``1 / sqrt(n)`` for fewer pairs, so at
  1K the image mode leaves a jitter of about 52 dB at its start shift, no
  better than the blind loop at a zero offset there (about 50 dB at the
  front-end tap of ``t2_mer_noiseless_1k``).
* The centre carriers of acquisition P2 symbols still fall short of their
  neighbours: 32.26 dB against 42.76 dB on P2 in ``t2_mer_noiseless_1k``
  on an earlier RTL, where P2 as a whole reached 42.07 dB, and 32.94 dB
  against 44.87 dB in the present run. The first symbol of the frame in
  which windows start has no measurement, its later symbols are corrected
  from the measurements of the symbols before them, and the first symbol of
  the next frame takes those measurements before its own frame gives one.
  After a wrong P1 integer offset the measurements of the start frame are
  taken on another carrier and the first P2 symbol of the next frame is
  corrected with them. No test sends such an offset. At 16K and 32K, with
  one P2 symbol a frame, the frame after the start frame can still precede
  the fractional step where that step waits for the CP result, and no test
  of those sizes was run on the centre-carrier correction or on the ring
  rotation.
* The centre-carrier measurement is biased when paths lie more than about
  ``N / (3 S)`` samples after the window advance, fully in DVB-T, whose pilot
  sign at the centre carrier is fixed. Firmware must then leave ``CTL_CCEN``
  low, and the block gives it no figure to decide by.
* The P2 symbols of the frame in which T2 windows start are read from the
  ring after the fractional step made at the guard found and rotated by it,
  but they are transformed before the CP check, so an integer residual
  stays in them. Near half a carrier the guard-correlation angle takes
  either sign, and where it takes the side away from the residual the CP
  check corrects one carrier and those symbols follow no sent symbol: four
  P2 symbols before ``EV_L1_READY`` in ``cp_step_half_1k``, which passes
  because firmware waits for that event. Where no guard-correlation beat was
  taken by the guard found, or the loops were frozen then, the step waits
  for the CP result and those symbols keep the P1 fraction error. No test
  runs that case at the top level.
* The P2 symbols of the frame in which windows start stay just below 40 dB
  in the noiseless runs, while the following frames meet it. In
  ``t2_mer_noiseless_4k`` those four symbols read 38.34 to 39.55 dB (39.38
  to 39.59 dB without carriers 1697 to 1711), the next frame 40.22 to 40.70
  dB and the one after 41.97 to 42.33 dB. In ``t2_mer_noiseless_8k`` they
  read 37.49 and 42.12 dB, and 43.98 and 42.26 dB without carriers 3401 to
  3415, the first symbol having no centre-carrier measurement. The carrier
  word at lock was 0.0004 carriers from the sent offset at 4K, so the
  fraction left after the step is not what limits them. The rotation makes
  the samples equal to a derotation with the new word, the DC line and the
  image included. The cause of the rise over the first frames was not
  found, and the gearing of the DC and IQ loops (architecture, section 7,
  step 1) was not separated from it. The per-symbol figures were computed
  offline from the dumped cells of the runs.
* The step index given to the ring rotation is ``ring_widx + 64`` at the
  step, the bound that the tracking unit uses for the derotator, channel
  filter and Farrow delay, which hold about 40 samples. It is not the exact
  first sample of the new word, because the new word passes the channel
  filter and the Farrow interpolator over several samples, so no single
  sample marks it, and that delay was not measured. The window that
  straddles the index therefore carries a constant phase offset of
  ``2 pi f M / N`` between its samples before the true switch point and
  those after it, for ``M`` samples between the two and a step of ``f``
  carriers. At 1K and half a carrier that is 0.196 rad for the whole 64
  samples and 0.074 rad for the 24 samples beyond a pipeline of about 40,
  about 20 to 29 dB MER for that window. It falls on an L1 P2 symbol
  whenever the guard is found during the P2 symbols of the frame in which
  windows start. These figures were computed in the design review, not
  measured, and no test isolates this error.
* A CW tone biases the fractional step taken from the guard-correlation
  angle at 1K to 8K, and only the FLL removes that bias afterwards. With the
  tone at signal power in the P1 band (``cw_p1_band_1k``) the step is off by
  about 0.135 carriers, and with the tone 6 dB below it
  (``cw_p1_band_m6_1k``) by about 0.04 carriers. These figures were computed
  in the design review, not measured.
* The ring rotation adds four cycles to every transform read
  (``RING_RR_LAT`` 6 against ``RING_RD_LAT`` 2), and the transform engine's
  three-bit count of reads in flight reaches 6 of its 7 when every cycle is
  granted. ``bol_gi_rot`` (eight quarter-wave tables and twenty-four
  multipliers a channel) misses the 2.5 ns clock before repair in its first
  stage, where the low partial product of the phase follows the distance
  subtract: by 173 ps in ``make synth-unit UNIT=gi``. A form with the whole
  phase product in one stage missed by 182 ps there and by 131 ps in the
  table stage, and a form with a copy of the step per lane by 279 ps, so
  these figures move by about 100 ps between forms and runs. The unit grows
  from 70,945 to 90,420 cells, from 17,084 to 18,303 registers and from
  118,777 to 121,195 um2 against the same command on the RTL before the
  rotation. Its layout estimate missed the clock by 219 ps before and by 299
  ps with the rotator, both on paths of ``bol_gi_spphase``, which vary by
  run as well. The distance subtract can move a stage earlier, into the
  grant cycle's register, or the rotator can take another stage, which
  would raise ``RING_RR_LAT`` to 7, the limit of that count. Neither was
  done. The disarm of the rotation and the bound on the rotated distance (a
  32-bit subtract and compare and a zero test of the distance's high bits)
  came after these figures and were not synthesized. The zero test lies
  beside the low partial product, not in front of it.
* The fractional step at the guard found is made in DVB-T as well, at 2K
  and 8K, with the same rotation of the ring reads. Of the DVB-T tests only
  ``dvbt_awgn_2k_g32`` was run on it (data MER 0.11 dB below the float
  receiver, carrier word -0.0003 carriers at lock); 8K and the echo, loss and
  alignment cases were not.
* With an area trigger the P1 decision can arrive after the guard-interval
  unit's deadline once the last path lies more than 256 samples after the
  first (margin 256 - D samples). A late area trigger can leave the P1
  phasor sum empty, and that detection is then dropped, so the P1 is lost.
* A level fall at a P1 moves its timing late, because the metric of the P1
  detector is divided by the energy of the last 2,590 samples, which holds
  the louder samples ahead of the P1 over the rising edge and the start of
  the plateau. At a 6 dB fall the float model places the P1 138 and 144
  samples late at a threshold of 0.25 (the firmware's), 136 and 144 at 0.6,
  and the block counts ``EV_P1_MISS``
  (``p1_level_step_1k``).
  A rise moves it early by less (36 samples in the same run). In a
  float-model probe on the same stream, dividing each correlator sum by the
  energy of its own samples instead left the two falls 88 to 94 samples
  late at either threshold, still outside the 64-sample gate, so that change alone does not
  remove the miss. No other normalization was tried.
* The P1 region takes in groups at 7/8 of its limit when their angle lies
  within 1/16 turn of the peak's. A CW whose shoulder carries that angle
  can widen the region and move the timing. A float-model probe over eight
  CW positions at signal power found 317 of 320 frames against 318 without
  the wide groups. Its shoulders, of about a third of the peak, lie below
  7/8 of the limit at ``CTL_P1FRAC`` one half, so the probe does not test
  the angle condition, which decides only between 0.4375 and 0.5 of the
  peak. A sweep of the CW frequency with a shoulder above 0.44 of the peak
  was not run, and no registered test sweeps the CW frequency.
* The CP check on P2 pilots uses a margin of 33/32, which
  ``trk_cp_p2_32k_res42`` checks at 32K, 25 dB and 0.42 carriers. The lower
  margin accepts a wrong candidate more easily where few P2 pilots are
  summed (about 140 at 1K), and no unit test measures that rate at low SNR.
* Near half a carrier of residual offset, the CP check can miss its margin on
  every sweep, and ``bol_ctl`` restarts the channel after eight such sweeps
  (``ctl_acq_bounds``). A residual that stays near half a carrier at every
  acquisition, for example from a bias of the P1 fraction, restarts it again
  each time. No top-level test places the residual there.
  At 16K and 32K the fraction from the guard correlation is now removed
  when the guard is found, so only the first P2 symbol, written to the ring
  before the step, is checked near half a carrier. When it fails the margin
  the next frame's P2 symbol, derotated after the step, gives the integer,
  so the acquisition locks one frame later instead of restarting. In the
  unit stimulus that first check failed at -0.42 carriers in
  ``trk_gifrac_16k_p50`` and ``trk_gifrac_16k_p60`` and the correction was
  still within 0.0013 carriers. The check does not use the angle to pass
  its margin, and the frame lost is not measured at the top level.
* For a CP result from a P2 symbol windowed before the guard-correlation
  step, the angle moves the integer by one toward the lean from 3/8 carrier.
  No unit test has a CP result on the far side of a residual near half a
  carrier at 16K or 32K, so that move is not exercised.
* At 16K and 32K the first P2 symbol of an acquisition, and the L1 cells it
  carries, keep the whole P1 fraction error, because it was written to the
  ring before the guard was found. With the decision on the P2 guard that
  symbol is the one the guard is decided on, still in the ring when the
  windows start, so it now always reaches the L1 port (6.58 dB in
  ``t2_awgn_32k``, which lowers the P2 figure over five symbols to 13.23
  dB; 17.24 dB in ``t2_awgn_16k``, 21.02 dB over five symbols). Skipping
  windows that start before the fractional step, as those before the P1
  offset load are skipped, is not built. Jobs windowed before the step are not
  tagged, so ``bol_chest`` measures that symbol for the centre-carrier
  correction as before. The one top-level run at 32K on the RTL with the
  step at the guard found (``t2_awgn_32k``, 0.19 carriers) gave the P2
  symbol of the first frame checked 23.50 dB. Whether a symbol windowed
  before the step was among the five checked was not looked into, and no
  run placed the residual near half a carrier.
* The guard metric's best-lag sums on ``gi_corr`` are compared with the
  model at every 97th sample in the metric tests. Of the cases with a lag
  span, ``gi_metric_t2_frames_16k_p60`` and ``gi_metric_t2_frames_32k_p60``
  (full suite, 35,147 and 46,200 beats, none differing) were run with that
  comparison, and the other 16K and 32K cases were not.
* At a guard of 1/128 the second candidate of the pair step is never taken,
  because the two fractions lie only 0.0078 carriers apart, below the 1/64
  margin. A residual between the pair's limit of 0.496 carriers and half a
  carrier is then stepped one carrier wrong. No test places a residual
  there.
* A CP pair that spans a P1 counts toward the CP collapse. At 16K and 32K
  that is one pair in five.
* ``trk_cp_memory_full`` gives a drift error of 7,481 LSB against 129 with
  ``CTL_CPDIST`` 255 and a CP density of 15 %. The shipped tables have about
  2 % continual pilots.
* In acquisition the windows that start before the P1 offset load are
  skipped, so L1 is read from the frame after the first P1. The floor covers
  the P1 offset load only, not the corrections of the CP check.
* The sampling pull-in counts only CP pairs with a correlation of 3/4 or
  more, so at very low SNR it may never complete. At 32K its last step
  also takes a single pair.
* At the top level the drift of the single pair that makes step 1 of the
  sampling pull-in at 1K carries the inter-carrier interference of the
  uncorrected 50 ppm and of the carrier residual that the guard-correlation
  angle leaves, because the same pair also makes the frequency refinement.
  Step 1 landed between 47.45 and 53.99 ppm of 50 ppm in magnitude over
  eight runs of the case of ``sync_50ppm_first_frames_1k`` at 80 dB (+50
  ppm at 20.354 spacings and -50 ppm at 20.171, seeds 1, 4, 54 and 55), and
  in two of them the phase residual of that pair was 18 and 22 mrad rms
  against 3 to 5 mrad on the pairs after the steps. These runs used a local
  copy of that case with a tracking trace, not a registered test. Step 2,
  on the P2 pair of the last acquisition frame in all eight, left at most
  1.1 ppm, but where it comes from the P2 pair of the first locked frame,
  the first two data symbols of that frame keep the error of step 1.
* A pair windowed before a frequency step of the pull-in or of the
  refinement still updates the FLL, as one windowed before a timing step
  no longer updates the sampling loop. With ``CTL_FLL_KP`` 2 its
  proportional term puts a quarter of the corrected residual back until
  the next pair. This was found by reasoning and was not measured.
* During step 3 of the sampling pull-in the sampling loop keeps updating,
  so the mean that step 3 adds also holds what the loop corrected while it
  was summed, and the proportional term in effect during its pairs is
  cleared without being taken into the integrator. With ``CTL_SCO_KI`` 6
  and 32 pairs at 1K this can repeat about half of the residual left by
  step 2. This was found by reasoning and was not measured.
* In T2 at 16K and 32K a frame has a single P2 symbol, so no pair exists
  before the first data pair of the first locked frame, and its first data
  symbols keep the offset that the start of the sampling loop from the
  guard lag leaves (architecture, section 7, step 4). The steps from a
  single pair make the first correction on that first data pair, which
  at 16K brought the data MER from 1.28 and 1.27 dB to 0.83 and 0.88 dB
  below the genie receiver. With the slope divided by the mean product
  distance it was 0.95 and 0.89 dB below (``make test SUITE=full
  TEST='sync_50ppm_*_16k'``), so that change does not mend this case,
  whose error lies in the offset left before the first pair. The 32K runs
  were not repeated.
* Lock waits for a FEF P1 taken by a gate of the flywheel. With the P1s of
  the first two FEF parts blanked and ``CFG_FEFINT`` 3 the first data cell
  came in frame 9, 8 frames after the first P1 (lock at 36.49 ms,
  ``make test TEST=fef_phase_unknown_1k``). With ``CFG_FEFINT`` 4 and the P1
  of FEF part 0 blanked after the configuration load, lock came at 31.05 ms
  and the first data cell in frame 8, 7 frames after the first P1
  (``make test TEST=fef_phase_unknown_miss_1k``). Before the phase is
  confirmed, every gate that closes without a decoded P1 costs the windows of
  one T2 frame, also when it was a T2 slot, and two FEF P1s missed in a row
  before lock restart the channel at the bound of ``2 CFG_FEFINT + 3`` frame
  starts. Neither the T2 slot case nor the restart is measured at the top
  level.
* In T2 acquisition a collapse with no decoded P1 after it is declared only
  after 2^23 samples (0.92 s at 9.14 MS/s), unless ``adc_sig_present`` falls
  or ``CTL_TOUT_LOCK`` ends it first.
* A restart now waits in RESTART until the symbols that the channel
  estimator releases are drained, about 334,000 core cycles (0.84 ms) for
  the three symbols waiting at 32K lock and at most 445,456 for four slots
  (architecture, section 6.3). A drain condition that never comes would hold
  the channel in RESTART, which only the control unit's bound checker flags.
* At 16K and 32K the T2 guard is decided on the P2 guard of the frame after
  the first P1 (guard-interval unit specification, section 3.5). Under a
  0 dB echo inside the guard that decision is refused at most delays, and
  the run of twelve hits decides as before, which at 32K took more than
  the first three frames after the first P1 for the frame lengths of the
  tests (``t2_awgn_32k``, five frames on the RTL before the change). The
  float sweep (``gi_p2_sweep``) refused every stimulus with a 0 dB echo at
  a quarter of the guard or more, apart from 1/128 at both sizes and 1/32
  at a quarter and a half of the guard. The unit cases decided 1/8 under an
  echo at 256 samples (32K) and 128 samples (16K) and refused it at 1,024
  and 3,000 samples (32K) and 512 samples (16K). No top-level test with an
  echo was run on this change.
* The decision on the P2 guard can give the next longer guard under a 0 dB
  echo at 0.94 of the guard or more when the P1 timing lies on one path or a
  quarter of the delay off the midpoint of the pair (computed without noise
  for every T2 guard of both sizes at delays in steps of 8 samples). The P1
  detector places the timing at the midpoint when both parts of the peak
  join its region, and no test places it elsewhere. The search stops at the
  first guard found, so the run does not correct such a decision.
  With such a guard the P1 timing check can pass for some frame lengths (a
  data length of 48 symbols at 32K gives no refutation) or re-anchor twice
  before its slip restarts the channel (Design Review, section 14, R8).
* When ``ctl_gi_en`` rises within about ``N_G + 2,048`` samples of the P2
  symbol the guard is decided on, no guard-correlation beat is taken before
  the decision. The fractional step then waits for the CP result, and the
  single P2 symbol of that frame at 16K and 32K leaves with the P1 fraction
  error (Design Review, section 14, R9). No test runs the case.
* Until the decision on the P2 guard is made or refused, the filter length
  of the run is not shortened. If no decoded T2 P1 qualifies (every decode
  after the first one fails), the whole search runs without the adaptive
  filter length. Guards of one size listed less than two samples apart can
  refuse the decision, because the division of one segment is still busy
  when the beat of the next arrives.
* An acquisition T2 P1 carries the guard-interval grid only when its
  distance from the old grid is below ``min(N_G / 2, 1,024)`` (Guard
  Interval, section 4.2). At the shortest guards this bound is below the
  frame-to-frame wander of the P1 timing under an echo inside the guard
  (about 20 samples at 1K), so such a frame, the first locked frame
  included, is placed from its P1 timing and its windows move by that
  wander. No top-level test has been run at those guards with an echo.
* A middle grid off a true symbol start by 2 samples or more was seen in
  the model of ``t2_fef_carry_1k`` for some FEF lengths (2 samples at most
  lengths from 7,784 to 7,816), and by 18 samples for seed 42, with the same result
  before and after the rule for hits cut at the period end. The cause has
  not been traced. A carry cut at the period end was not found in a seed or
  FEF-length sweep of that case to be the earliest peak of a run, so no
  unit case shows the error that the rule for cut hits removes.
* The P1 bursts of the older metric cases (``gi_metric_t2_p1_carry``,
  ``gi_metric_t2_p1_undetected`` and ``gi_metric_t2_frames_*``) have a power
  of 1 against ``2 / N`` for the symbols, and the stimulus is scaled and its
  noise set from the mean power, which the bursts dominate. The symbols of
  those cases therefore lie far below the SNR their table gives. With a
  burst every second symbol at 32K the guard correlation of a P2 symbol
  measured 0.52 instead of about 1 at the 25 dB stated. The ``t2_p2_*``
  cases scale the burst to the symbol power, and the older cases were
  left as they were.
* The correlation at lags around ``N`` at 16K and 32K takes the largest of
  three or five magnitudes, so the metric of a hypothesis with no
  correlation sits a little higher than with one lag. No unit case measures
  the guard decision with lags below 30 dB SNR or with an echo, and no case
  counts false decisions.
* The offset handed to the sampling loop comes from the magnitudes at the
  best lag and its neighbours. Without noise it is within 0.14 samples up to
  60 ppm (4.3 ppm at 32K, 8.5 ppm at 16K), worst where the copy lies next
  to the outermost lag and its outer neighbour is missing. The top-level
  run of this change (``sync_50ppm_plus_32k``) was made on the commit that
  started the loop from the integer lag only.
* A P1 decided while the ADC clips, before the long AGC block that shows the
  clipping has ended, is not caught by the burst-mode rule. The P1 timing
  check then re-anchors the acquisition frame on the next decoded P1, T2 or
  FEF, with the window offset at zero, and restarts the channel only at the
  third refuted P1 since the restart (``gi_win_slip``). In
  ``loss_return_1k`` the burst-mode rule discarded the first P1 of the
  return, so the check did not act at the top level. No test measures the
  loop results that a re-anchor keeps from the windows of a late anchor,
  and the guard-interval unit specification (section 4.2) argues only by
  reasoning that they do no harm. An offset that ``bol_trk`` delivers after
  the re-anchor from a symbol windowed before it would move the new frame by
  the error of the old anchor. No test has such a case. Two failed decodes
  in one frame void the check, so a late first P1 then goes unseen. Three
  P1s missed in a row between decoded ones, for example three FEF P1s at
  ``CFG_FEFINT`` 1, still restart an acquisition whose timing was right.
  With the re-anchor, ``fef_miss_acq_1k`` and ``fef_long_miss_acq_1k`` lock
  at 22.43 ms with no ``EV_LOSS``, where the slip at the first refuted P1
  restarted both at 11.56 ms and lock came at 33.30 ms.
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
* The control unit drops a configuration load that arrives in RESTART, AGC
  or P1_SEARCH, because ``ctl_acq`` is high from RESTART on and only a load
  pulse that arrives in P1_OFFSET is held. ``EV_P1_FOUND`` can be left set
  across a restart of every kind. Every decoded P1 at lock sets it, so it is
  still set when a loss of lock or ``EV_SIG_LOSS`` restarts the channel, and
  a T2 P1 of another S2 sets it in the cycle in which it raises ``EV_LOSS``.
  Firmware that answers the left event commits during the restart, and the
  load is lost. WAIT_CFG then ends after 2^23 samples with ``EV_LOSS``
  (bol_ctl Acquisition and Lock Control, section 4.5), so the channel no
  longer hangs while ``CTL_TOUT_LOCK`` is zero, but the acquisition costs
  that wait (0.92 s to 4.5 s) and a new start. A FEF P1 decoded in the
  search sets no event, so a commit made on the event that ends the search
  is kept (``fef_event_commit_1k``). The interface specification (section
  4.1) asks firmware to clear the event after a restart. The bound is run on
  the control unit alone (``ctl_acq_bounds``), and no top-level test runs
  the left event (Design Review, section 16, E1).
* A P1 decoded less than ``N + N_G`` samples after the last decoded T2 P1
  is taken for its echo and dropped (``gi_second_p1_in_gate``). At 32K a 0 dB
  echo near 4,096 samples still keeps the channel from lock
  (``echo_inside_guard_32k``, ``echo_past_guard_32k``).
* FEF P1s and failed decodes do not become the reference of the echo
  filter, so the echo of a FEF P1, or the decoded echo of a T2 P1 whose own
  decode failed, is not dropped. In acquisition an echoed FEF P1 becomes
  the FEF P1 of the FEF phase, so the T2 P1 that follows lies ``CFG_FEFLEN``
  less the echo delay after it, and the phase is not confirmed at the first
  locked frame (guard-interval unit specification, section 4.6). An echoed
  T2 P1 restarts the acquisition frame on the later path. This was found by
  reasoning and was not traced further in the RTL, and no test runs either
  case.
* A catch-up window of ``MAX_FFT`` points is requested when it started up
  to ``3 MAX_FFT / 2 - 64`` samples back, which leaves ``MAX_FFT / 2``
  samples for the wait of its load (guard-interval unit specification,
  section 4.1). The wait of about 15,000 samples behind three other 32K
  channels was computed from the scheduler budget and not simulated with a
  P2 guard decision on several channels at once. A longer wait drops the
  window in the overrun check, which counts the drop.
* After ``CTL_DC_EN`` is cleared and set again in lock, the DC gear runs its
  law from ``s = 10`` up to the tracking value, which takes 0.35 s at
  ``CTL_DC_SH`` 10 (ADC front end specification, section 2.2). A level step
  in that time moves the line left at the centre carrier faster than the
  centre-carrier average of the channel estimator follows, as the gear did
  after lock before it was set there. No test runs a level step during that
  run of the gear.
* The P2 bank must be the data bank plus one and fit the P2 grid, so at
  ``P2DX`` 6 the data span is capped at ``N / 8``. A 0 dB pair wider than the
  data bank (300 samples at 2K, 144 samples at 1K) is not equalized
  (``p1_sfn_top_2k``, ``echo_past_guard_1k``).
* In T2 acquisition the windows follow the middle grid of the
  guard-interval run (guard-interval unit specification, section 4.2),
  which does not centre every channel. An unequal pair is placed on its
  stronger path, so a -6 dB echo 40 samples after the first path at guard
  64 lies 5 to 7 samples past the guard in the acquisition P2 symbols and
  the first locked frame until the first window request. A 0 dB pair close
  to the guard spreads the metric's peaks over most of the period, and at
  120 samples in a guard of 128 the grid lay up to 43 samples from the path
  midpoint (``python3 dv/unit/gi/grid_sweep.py``). No top-level test runs
  the unequal pair.
* The frames of the acquisition that start from a P1 before the one that the
  guard-interval grid is linked to are placed from their P1 timing, and so
  are all acquisition frames when the last P1 detection before the guard
  is found is not decoded as a T2 P1. A frame that starts from the wait
  after a FEF P1 keeps the base of the frame before the FEF part, so the
  grid is carried with the wander of the two P1 timings. Neither case was
  measured.
* The noise estimate restarts at every window move within the first
  ``a + 2`` symbols after a restart (equalizer specification, section 3.5),
  and the CSI-invalid span counts from the last such restart. A window that
  kept moving early would therefore keep the cells marked for as long, and
  no bound on that span is given. This was found by reading the
  specification, and no test moves the window more than once.
* In DVB-T the windows lie on the guard-interval peak until the first
  window request, which takes effect at the symbol after the one that
  confirms the pilot phase. Under a -6 dB echo 40 samples after the first
  path at guard 64 the peak placed the window 16 to 20 samples before the
  requested place, the echo about 4 to 8 samples past the guard. The TPS
  symbols up to the request, one with a confirmed phase and those marked
  ``JT_NOPHASE`` before it, leave the L1 port with that window, and the
  checked one fell 5.6 to 10.4 dB below the float receiver
  (``dvbt_echo6db_first_2k``, section 1). The data cells, which leave from
  the first locked frame, all carry the requested offset.
* The window probe (architecture, section 4.2.1) is T2 only. A DVB-T
  channel has no P2 symbol whose pilots give an impulse response on their
  own, and its first impulse response needs the time filter of several
  symbols, so the case above has no mend yet.
* A probe that gets no answer holds the channel's windows until the wait
  bound, ``3 MAX_FFT / 2 - 64`` samples after its window start, about five
  1K frames in a 32K build. That happens only when the transform drops the
  probe or a CIR job is pending when it arrives, neither of which occurs in
  an acquisition whose ports are ready. A P1 decoded during the wait is
  held. A window of the probed frame that reaches past the start of that P1
  is then dropped with the frame, a second P1 decoded in the same wait
  replaces the first and the frame between them requests no window, and a
  held decode whose detection has timed out skips the P1 timing check (the
  check stays armed for the next P1). No test runs an unanswered probe
  across two P1s.
* The worst round trip of a 32K probe with four channels was computed
  (Design Review, section 18, G2), not run. It lies at the wait bound, and
  a probe that reaches it leaves its P2 symbol where the offset in force
  places it. ``t2_awgn_32k_nch4`` ran with four channels acquiring together
  and gave no overrun or deadline event, but it does not trace the probes.
* A probe unloads as a P2 symbol and writes its pilots to bank 2 of the
  pilot memory, admitted on the data room alone. In acquisition the room
  needs an empty data delay, so no waiting P2 or closing symbol can lose its
  pilots. A bank with ``CFG_LDATA`` zero committed during lock without a
  restart would start probed frames while such symbols wait. This was found
  by reading the design and is not run.
* The P2 job after its probe waits until the probe's impulse-response job
  has loaded, because a P2 symbol needs no CIR job pending. The wait is part
  of the probe's round trip.
* The middle grid is not used for DVB-T, whose acquisition frame starts at
  the last peak of the run, nor for a guard decided on the P2 guard at 16K
  and 32K, which gives the P1 timing. At 16K and 32K a run spans hundreds of
  thousands of samples, and a sampling offset moves the peaks along it (about
  12 samples over 13 periods at 32K and 50 ppm), which the middle does not
  remove.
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
  (``t2_awgn_8k``), and so does it with the seven-symbol 1K frames of
  ``sync_50ppm_first_1k``. At 32K the three-frame target would be missed.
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
  ``dvbt_talign_move_2k`` and ``dvbt_partial_epoch_2k_g32``. A
  locked frame cut short by a second disagreeing write before its first
  carrier reaches ``bol_cell`` is dropped with the partial frames around it
  (cell mapper specification, section 3.7). A further write before a pending
  partial frame starts is covered by assertions only.
* A ``C_TALIGN`` write whose positions disagree with the confirmed
  scattered-pilot phase modulo 4 is taken, not refused. A wrong TPS decode
  written by firmware therefore moves the scattered-pilot positions of every
  later symbol until the next write or restart.
* The discontinuity flag after a frame cut onto position 0 is tested at the
  top level in ``dvbt_talign_pos0_2k_g32``, and a write that agrees with the
  alignment in ``dvbt_talign_agree_2k_g32``. The locked frame with no symbol
  left by a write in the cycle of a frame start is tested in ``gi_align`` at
  the job tag only. No top-level test makes a second disagreeing write, so
  the locked frame dropped between two partial frames is not tested there.
  The saturation of the dropped-symbol count at 255 is reached by no test.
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
* The CIR capture takes the next CIR job of its channel after the even job
  of a MISO pair as the odd job without checking its label. This relies on
  the channel estimator sending the odd job next (interface, section 5.1).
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
* ``dat_room`` is decided for the symbol that follows the last one unloaded.
  A job after a window skip, a partial DVB-T frame or a cut onto position 0
  carries ``JT_DISC`` and waits for an empty delay (chest specification,
  section 3.6). An unload that breaks the sequence without ``JT_DISC`` would
  still write the pilot memory and the P2 or closing metadata while a symbol
  that needs them may wait. The window unit sets ``JT_DISC`` at a skip, a
  FEF cancel, a park, a pilot-phase correction, a partial frame and a cut,
  but not at a T2 frame that a decoded P1 starts before lock, which was not
  ruled out as such a case. It was found by reading the control logic and
  was not simulated. The DVB-T partial frame is simulated by
  ``chest_dvbt_realign``.
* A CPE that arrives for a released symbol after the next epoch has started
  is not counted as a later observation for the other released symbols,
  which then hold their earlier observation. The CPE follows the last beat
  of its unload by about 252 cycles (bol_trk Tracking, section 3.4), so only
  an unload that starts within that time is exposed. No test checks the case.
* ``bol_trk`` forms no products between symbols of different pilot sets, so
  the first data symbol after the P2 symbols, the closing symbol and the first
  P2 symbol after a data or closing symbol take only their window move as
  CPE step and leave the loops unchanged. The common phase that such a symbol
  turns is missing from ``trk_cpe``, which the time filter of ``bol_chest``
  uses to align its observations. With the FLL locked the turn is small. Its
  effect on MER was not measured apart.
* With the P2 symbols tracked on their own pilots, the P2 symbols of the
  first frame lost ground against the float receiver in ``t2_fc_change_1k``
  (26.23 against 28.06 dB, before the change 27.87 against 28.15 dB; P2 over
  the run -0.67 dB against -0.28 dB) but not in ``t2_awgn_1k`` (-0.13 dB
  against -0.30 dB). The cause was not investigated.
* The window search of ``bol_trk`` latches ``JT_WOFF``, ``JT_FRM``, the tap
  spacing and the job size at the first tap of every impulse-response job of
  the channel and reads them when its divider ends, about 40 cycles after
  the last tap. A job that starts within that time, such as a probe job
  queued behind a data job, would give the earlier request the later job's
  offset and frame. It was found by reading the RTL and was not simulated.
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
* At 8K and 30 dB SNR the P2 MER of ``t2_pp_change_8k`` lies 4.99 dB below
  the float receiver (22.94 against 27.93 dB over 14 symbols), and the two P2
  symbols of the first frame read 16.01 dB against 27.97 dB. The data symbols
  are within 0.09 dB. The test has no P2 MER target, and the cause was not
  investigated.
* The symbols of a DVB-T partial frame that arrive with ``ce_gap`` low count
  in the MER period and update the noise estimate, although the cell mapper
  drops them, because the partial range is decided after they leave the
  equalizer (Design Review, section 12, R8). A symbol between the equalizer and the cell mapper when
  ``ctl_out_en`` falls is counted and not delivered. So is a symbol of a
  frame before the first locked frame whose bank already holds the full
  configuration and which reaches the equalizer after ``ctl_out_en`` rose,
  because only the cell mapper knows the number of the first locked frame.
  The noise estimate also takes the symbols held in WAIT_L1 for the FEF
  phase, which the MER period now leaves out. No test runs these cases
  (found by reasoning).
* A cell with no noise estimate reads the nominal CSI of 1.0 with the invalid
  flag. Where P2 symbols carry no continual pilots, every L1 cell of the
  acquisition frames and every P2 cell of the first locked frame is such a
  cell, so a decoder that weights cells by CSI decodes the first L1 with
  equal weights whatever the channel. On the 0 dB echo at 120 samples of
  ``echo_inside_guard_1k`` equal weights gave one or two wrong L1 bits in
  every acquisition frame with the testbench's earlier bit layout, and the
  firmware stand-in now weights such cells by its own noise estimate
  (verification plan, section 2.2). No low-SNR L1 decode was run (Design
  Review, section 12, R7).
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
* In causal mode the recursion restarts at every DVB-T frame, and the
  columns not yet observed in the frame hold the previous frame's estimate
  (channel estimator specification, section 3.3). In
  ``chest_causal_dvbt_dy4`` (``Dx`` 3, ``Dy`` 4, 20-symbol frames, no noise)
  the first three symbols of the second and third frames reached -14.5 dB
  against the true channel at worst, against -12.6 dB for the worst later
  symbol. Before the held estimates they reached -2.2 dB, with a quarter of
  the columns zero in the first symbol. Continuing the recursion across the
  frame would lower the noise of the first observations of each frame, but
  the equalizer's noise count would then have to follow it. The first
  ``Dy - 1`` symbols after a start, drop or restart still have zero columns
  for the phases not yet observed, in T2 without a P2 and in DVB-T alike
  (``chest_causal_dvbt_restart`` checks the DVB-T case against the model).
  A configuration commit that changes the bank at a DVB-T frame start drops
  the held estimates as well, so the first three symbols of that frame have
  zero columns for the phases not yet observed (Design Review, section 14,
  R11). No test runs it.
  The held estimates rely on ``L_data`` being a multiple of ``Dy``, which
  holds for DVB-T (68 symbols, ``Dy`` 4). No top-level test runs causal
  DVB-T.
* CSI needs ``CTL_NVSH`` of 8 or more for its accuracy. With 4 the estimate
  of a 1K symbol has a standard deviation of about 0.8 dB, and every P2
  symbol of a frame takes one such draw.
* CSI carries the CSI-invalid mark until the noise estimate rests on
  ``2^CTL_NVSH`` continual pilots. At 1K with ``CTL_NVSH`` 8 that is every
  data symbol of the first locked frame, so a decoder has no valid CSI for
  that frame. The cells keep the CSI of the running estimate.
* The firmware stand-in leaves ``C_CFG_NOISE`` at zero, so the top-level
  tests take the bank factors of the table set, which hold for its equal
  continual and scattered pilot amplitudes only. A configuration with
  another amplitude ratio needs its own factors in ``C_CFG_NOISE``
  (``eq_csi_amp_ratio_8k``); no top-level test runs one. In DVB-T all
  continual pilots sit at one phase, which moves CSI by about 0.5 dB.
* CSI counts the interpolation error at the continual pilots as noise, so it
  reads low under a 0 dB echo (``csi_echo_1k``).
* CSI counts the lag of the causal recursion behind a residual sampling
  drift as noise, so it reads low in causal mode while the timing loop
  settles after lock and for about a frame after it (``csi_causal_1k``,
  ``csi_causal_dy4_1k``).
* The first locked frame keeps the window of the last acquisition frame,
  which is placed from the P1 timing, until the first window request of the
  frame takes effect (at the third data symbol in ``csi_echo_1k``). Under a
  0 dB echo a path of the first data symbols after lock can then fall
  outside the span of the data bank. An impulse response taken from a P2
  symbol of the locked configuration would place the window before the data
  symbols. It is not built, because it changes the tracking unit and the
  scheduler's budget.
* A channel move that a locked P1 shows first, at a frame start, is not
  taken from the P1 while the window stays within ``N_G`` of the new P1
  timing (guard-interval unit, section 4.3.1). The windows keep their old
  place until the first window request of the frame takes effect, and a
  move beyond half an impulse-response job is read folded and corrected
  only at the next P1, one frame later. ``gi_win_lock`` runs the rule with
  a tracking model. No top-level test moves the channel after lock.
* The impulse-response capture gives the offset of its symbol
  (``G_CIR_WOFF``) without the window base, and no register gives the base,
  so firmware cannot place the captured taps against the P1 timing of their
  frame once the base is not zero. The unit status gives the window's place
  against the P1 timing of the current frame only.
* The window base and the offset both take up a channel delay that drifts
  one way for as long as the channel stays locked, where the sampling loop
  does not absorb it. The tracking unit saturates the offset at 32,767
  samples, beyond which the windows would stop following the drift. This
  was found by reasoning, and no test runs such a drift.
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

* Six modules hold more than the house limit of about 600 lines of logic
  (counted without comments and blank lines): ``bol_gi_win`` 728,
  ``bol_gi_metric_corr`` 736, ``bol_gi_metric`` 719, ``bol_trk_loop`` 798,
  ``bol_trk`` 614 and ``bol_chest_centre`` 605. The top level (861) is
  port wiring, and ``bol_sine`` is a constant table. They were not split,
  because each split needs a new layout and equivalence run of its unit.
* The FFT scheduler applies earliest-deadline-first within each memory set. A
  small job preempts a large one whatever their deadlines.
* A data job of a channel must not start before the previous one has
  unloaded, which the scheduler meets because a channel's data jobs share one
  memory set.
* Several paths meet 400 MHz only after repair in layout (Bolero-DEMOD
  Implementation, section 4.3).
* A window that ended 2^31 samples or more before ``gi_widx``, after a job
  port held for about 235 s at 9.14 MS/s, compares as a future window in
  ``bol_gi_win`` and in the overrun check of ``bol_fft``. No test holds a
  port that long.

Verification:

* The constellation-capture check of ``csr_regs`` after a byte-0 write one
  cycle before a symbol's first carrier read ``G_CON_STAT`` right after the
  symbol's last carrier. With no random gap before that read it fell in the
  window described under registers and tables, and saw SEQ one short with
  DONE low and the count complete, on 5 of seeds 1 to 30. The check now
  waits four cycles, and seeds 1 to 30 pass. This was the intermittent
  failure of ``csr_regs_rinit`` that was put down to its random initial
  state.
* The testbench sends SISO P2 pilots six carriers apart below 32K and
  three apart at 32K unless a test sets ``+p2dx``, and the stand-in's
  acquisition configuration and the float receiver's L1 read assume the
  same. The DVB-T2 frame-structure standard places them the other way
  round, on every third carrier and on every sixth in 32K SISO only, as the
  team reads it (its text was not at hand to check). Only the ``echo6db_first_lock`` tests send the
  standard's spacing below 32K. Before the stand-in and the receiver took
  ``+p2dx``, such a signal on ``echo6db_first_lock_1k`` gave the float
  receiver an L1 of 32K and guard 4,971, and the stand-in rejected four L1
  decodes as implausible and never locked.
* The unit tests of the equalizer still give P2 symbols continual pilots,
  which the classifier no longer produces, so they test the equalizer on a
  class pattern that the block does not generate.
* ``gi_spphase_echo`` and its Verilator variant read the continual-pilot
  lists from ``build/tables``, which ``make tables`` writes. Run through
  ``dv/run_tests.py`` without it, the first fails as it should, but the
  Verilator variant passes on lists that were never read, because its
  unread memory reads as zero rather than X and the check looks for X.
* Verilator 5.052 hands ``$display`` and ``$fwrite`` a ``$signed()``
  part-select with the vector's higher bits still above the field, so a
  field whose sign bit is clear prints wrong (seen on fields of 8, 16 and 40
  bits, in vectors of 32 and 157 bits). The default simulator prints it
  right, and a copy into a variable of the field's width prints right in
  both. This was the failure of ``gi_metric_dvbt_awgn_verilator``, in which
  every real or imaginary sum of a ``gi_corr`` beat that was not negative
  printed with the next field's bits above it, although the beats matched the
  model in every bit. The metric testbench now copies the sums first. The
  CIR capture file of ``dv/tb/bol_tb_cap.svh`` and one error message of
  ``dv/unit/gi/tb_gi_win_jobs.svh`` still print such fields directly, and
  were not checked in a Verilator build.
* The coverage build (``SIM_COVERAGE=1``) turns every simulation into a
  Verilator build, compiled again for each test. On the loaded machine the
  builds of ``tb_csr`` and ``bol_tb`` and the P1 and scheduler runs passed
  their wall-clock limits, so ``make coverage`` cannot cover the CI suite in
  one run there. The random-initial-state tests run in it from Verilator's
  random start values, not from the default simulator's random state.
* ``t2_acq_1k_verilator`` of the full suite builds the top-level testbench in
  Verilator, which stopped with an internal error on the real power operator
  in the CSI decode of the testbench package. The decode now scales by
  shifts, and the test passed on commit ``0515468`` (``make test SUITE=full
  TEST=t2_acq_1k_verilator``, 1,981 seconds on the loaded machine).
* Verilator 5.052 evaluates the condition of every ``wait`` in a static
  process at each time step from time zero, whether or not a process waits
  on it. A condition that reads through a class handle made later (the
  transmitter or scoreboard of a channel) therefore stopped every top-level
  run at once with a null handle, in the silent-P1 probe. The top-level
  testbench now polls such conditions at the core clock edge, at most one
  cycle later than the ``wait`` resumed, and ``t2_acq_1k_verilator`` passes
  again (2,733 s of wall time with its build on the loaded machine). Its
  figures equal those of ``t2_acq_1k`` except the window offset and the P1
  integer offset of the status figures at lock and at the end (``bol_tb_fw.svh``),
  which print 655,365 and 872,357,632 for 5 and 0 by the part-select fault
  above. The checks of ``t2_acq_1k_verilator`` do not read them.
* A test listed in ``dv/known_issues.txt`` can get much worse without CI
  noticing, because a listed failure does not fail the run whatever its
  figures. ``echo_inside_guard_1k`` collapsed while listed (a wrong
  acquisition L1 bit, data MER -8.08 dB) and was found only by running it
  by hand. The runner compares no figure of a listed test with its row.
* ``cir_capture_miso_1k`` arms its MISO capture after a data symbol has
  left the port, so the capture normally meets the even job of a pair
  first. It does not arm between the two jobs of a pair, where the capture
  must wait for the next job labelled 0, and it makes no continuous MISO
  capture, no restart between the two jobs and no MISO capture at 32K.
  Those rules of the interface specification (section 5.1) have no
  top-level test.
* The MISO capture check holds each class to the two-path tolerances of
  ``cir_capture_1k`` and the odd class's power to 0.5 dB of the float
  receiver. An odd exponent one step off moves that power by 6 dB, so a
  wrong ``G_CIR_EXP2`` is caught, but the taps are not compared one by one.
  The comparison was tried offline on a capture made from the receiver's
  own response: classes in order passed, and classes swapped (4.43 dB on the
  second path) or an exponent one step off (6.0 dB) failed.
* In the one run of the test on an RTL with the odd job (commit
  ``84fd892``) both class exponents were 5, so no top-level run shows the
  odd exponent applied on its own. A probe with the second transmitter at
  180 degrees in place of 120, on the same RTL, gave exponents 3 and 5 and
  class figures near the channel's (odd class +9.50 dB from the even class,
  +9.75 dB computed from the paths sent; even-class echo +4.75 dB, +4.7 dB
  computed), but the float receiver mis-decoded the P1 of both MISO frames
  and gave +6.37 and +3.28 dB, so that stimulus cannot serve as a test
  against it. The cause in the receiver was not looked into.

5 Continuous Integration
========================

``.ci/run`` from a clean clone of commit ``0fe8bea`` (CI=true, an empty
HOME, no standard input, eight cores shared with full-suite runs) took
757 s: 296 passed, 0 failed, and 7 known-issue tests failed as listed. The
same run under ``taskset -c 0,1``, with every other process kept off those
two cores, took 2,412 s (40.2 minutes) with the same outcome. Only
documents, the known-issue reasons and the results record changed after
these runs.

6 Layout
========

``bol_eq`` is proved equal to its RTL only because its synthesis leaves out
the rewrites that are hardest to prove (implementation document, section
4.4). Built with them, its check reached the 1,800 s budget of ``make
pnr-unit UNIT=eq`` with 714 points undecided on commit ``6e24815``, and a
synthesized netlist of the present RTL still had the squarer of the noise
factor (``u_nv.u_nf.base_q``) undecided after 900 s. The setting costs
slack before repair (-347 ps against -211 ps in the release build), though
the routed unit meets timing at both corners. A later change to the
unit's products can bring the check back to its budget, and then the
target fails with no verdict.

``bol_adc``, ``bol_ctl``, ``bol_eq`` and ``bol_gi`` were laid out on this
release's RTL, and the seven other units on commit ``6e24815``, whose RTL of
those units is unchanged. ``make pnr`` has not run on a single commit.
