==================================
Bolero-DEMOD Fixed-Point Account
==================================

1 Method
========

Every cell, CSI value and MER word that Bolero-DEMOD reports is a measurement,
so every fixed-point choice is accounted for against floating point. Each
quantization point is measured in its own unit testbench, where the RTL and a
floating-point model of the same algorithm run on the same input and the test
prints the difference on a ``FIGURE`` line. The figures below are copied from
the unit documents (``doc/unit_<unit>.rst``), which record the last run of
each test. For this account the tests of ``bol_adc`` and ``bol_rsmp`` and the
top-level tests named in section 3 were run again. The figures of the other
units were not run again.

An error on the signal is given as a signal-to-error ratio in dB, the power of
the float output over the power of the difference. The channel estimator and
the equalizer give the same quantity as an error level relative to the signal
(for example -78.6 dB of unit power), which is the ratio with its sign
changed. A point that acts on a parameter or a decision rather than on the
signal (a phase, a slope, a level, a detection) is given in the unit's own
terms. Conditions such as the signal level, the FFT size or the SNR are kept
with each figure.

Every figure names the registered test that measured it, which is run with
``make test TEST=<name>``. A point without a figure of its own is marked
"included" when a figure of the same unit covers it, and "not measured" when
none does.

The float models are those of the units. The top-level float receiver
``dv/model/bol_rx.py`` differs from them in places (it resamples with a
windowed sinc, for example), so differences of algorithm belong to the
top-level comparison and not to this account.

2 Quantization Points
=====================

2.1 Signal path
---------------

The points of the signal path are listed below in the order of the chain,
from the ADC to the output cells. The ADC and resampler figures were measured
at -12 dBFS, except the derotator figures, which were measured at -3 dBFS.

==========================  =====  ===============  ==================  ===============  ==================================  ======================
Point                       Unit   Width, format    Rounding            Saturation       Measured against float              Test
==========================  =====  ===============  ==================  ===============  ==================================  ======================
ADC input to 16 bits        adc    16               exact               none             none                                by construction
DC-corrected sample         adc    16               exact               yes              not measured alone                  adc_loops
DC estimate                 adc    16 + 30          truncation          none             -85 dB residual (mean)              adc_loops
IQ-corrected Q              adc    16               nearest             yes              not measured alone                  adc_loops
IQ estimates g, p           adc    Q2.16, 46-bit    truncation          yes              image rejection of the mean         adc_loops
                                   accumulators                                          estimate, section 3.1
AGC log2                    adc    Q6.8             truncation          none             dead band -0.091 to +0.177 dB       adc_agc_track
Half-band coefficients      adc    Q1.15            nearest             none             82.8 dB stopband                    adc_hb
Half-band output            adc    16               nearest             yes              83.8 dB SNR against float           adc_hb
CORDIC phase                rsmp   24 bits          truncation          wrap             98.0 dB SFDR                        rsmp_derot
CORDIC parts                rsmp   22 bits          truncation          none             91.8 dB SNR against float           rsmp_derot
Derotator output            rsmp   18 bits          nearest             yes              included above                      rsmp_derot
Filter coefficients         rsmp   Q1.15            nearest             none             84.5 dB against float taps          rsmp_chain
Filter output               rsmp   18 bits          nearest             yes              included in chain figure            rsmp_chain
Farrow ``mu``               rsmp   16 bits          truncation          none             included in chain figure            rsmp_chain
Farrow Horner terms         rsmp   24 bits          truncation          none             included in chain figure            rsmp_chain
Resampler output            rsmp   12 bits          nearest             yes              62.0 dB SNR, whole chain            rsmp_chain
B-spline images             rsmp   float            none                none             67.4 dB at step 2.625               rsmp_design
Sample ring                 gi     12 x 2           none                none             exact, stored as written            gi_ring
Ring rotation phase         gi     12 bits          nearest             wrap             included in the output figure       gi_ring_rot
Ring rotation table         gi     Q1.14, 1,025     nearest             none             included in the output figure       gi_ring_rot
                                   entries
Ring rotation output        gi     12 x 2           nearest             yes, 12 bits     66.8 dB, worst 3 LSB against a      gi_ring_rot
                                                                                         float rotation
Ring sample into memory     fft    16 x 2           none (12-bit        none             exact                               none
                                                    integer)
Twiddle tables              fft    17, Q1.16        nearest             none             not measured                        none
Twiddle product             fft    18, Q1.16        half up             none             not measured                        none
Butterfly sums              fft    18 x 2           none                none             exact                               none
Twiddle multiply and shift  fft    16 x 2           half up at          yes, unused      forward 60.6 to 66.4 dB, inverse    fft_sqnr_1k to
                                                    ``16 + s``                           62.3 to 67.6 dB, forward by size    fft_sqnr_32k
                                                                                         in section 3.2
Block exponent              fft    6, signed        none                floor -32        exact                               none
Amplitude reciprocal        chest  16, U1.15        truncation          0xFFFF below     not measured                        none
                                                                        0.5
Least-squares estimate      chest  16 x 2           round half up       16-bit           not measured                        none
Exponent alignment          chest  16 x 2           round half up       16-bit, shift    not measured                        none
                                                    (right shift)       at most 15
Turn angle                  chest  16               modulo 2^16         none             not measured                        none
CORDIC rotation, 14 stages  chest  20 x 2, angle    truncation inside,  16-bit           not measured                        none
                                   18               round at output
Linear time interpolation   chest  16 x 2           round half up       none needed      not measured                        none
Causal recursion            chest  18 x 2           round half up       16-bit           not measured                        none
Wiener sum                  chest  36 x 2           round half up       16-bit           not measured                        none
P2 estimate in bank 1 or 0  chest  16 x 2           as Wiener sum       16-bit           not measured                        none
Whole estimate              chest  16 x 2                                                -65.4 to -69.0 dB, worst 3.7 LSB    chest_causal_dx6_dy16
                                                                                                                             to chest_reset
``|H|^2`` mantissa          eq     Q1.17            truncation          none             included in the reciprocal figure   eq_recip
Reciprocal                  eq     Q1.17            truncation          clamp 1.0        max relative 1.35e-5 (2^-16.2)      eq_recip
``Y conj(H)`` scaled        eq     21 bits          nearest             yes              included in the cell figure         eq_cells_64qam_1k
MISO ``|H|^2`` sum          eq     32 bits          none                yes              -76.2 dB of unit power rms, peak    eq_miso_16qam
                                                                                         2.83 LSB, CSI within 0.14 %
Equalized cell              eq     Q3.12            nearest             yes              -78.6 dB of unit power rms, peak    eq_cells_64qam_1k
                                                                                         1.75 LSB (1K)
                                                                                         -74.9 dB and 3.07 LSB (8K)          eq_cells_16qam_8k
Pilot residual              eq     20 bits          nearest             yes              modelled, variance within 0.001 dB  eq_cells_256qam_rand
Noise factor                eq     Q1.15            nearest (host)      clamp 1.0        see the CSI paragraph               eq_csi_wiener_8k
Corrected residual power    eq     52 bits          truncation          yes              included below                      eq_cells_256qam_rand
Noise variance              eq     52 bits          truncation          yes              included below                      eq_cells_qpsk_low
CSI                         eq     binary16         nearest             65,504           max relative 5.0e-4 with the        eq_csi_range_40db
                                                                                         2^-11 rounding
Decision scale              eq     Q4.8             truncation          none             in the MER figure                   eq_cells_256qam_rand
Error energy                eq     2^-16            nearest             none             median 0.03 dB, max 0.22 dB per     eq_cells_256qam_rand
                                                                                         carrier (256QAM, 32 dB)
MER word                    eq     32 bits          none                yes              not measured at saturation          none
Cell, CSI                   cell   48               none                none             none (copy)                         cell_t2
==========================  =====  ===============  ==================  ===============  ==================================  ======================

The IQ figures are loop figures against the applied imbalance of 0.05 in gain
and 0.05 rad in phase, not against a float model. ``bol_fft`` measured none of its points
alone, and its transform figures cover all of them together. The transform
figure is the lowest of full-scale, low-level and OFDM-like input. The
estimator points were measured only together, as the whole estimate against
the NumPy reference ``dv/unit/chest/chest_model.py``, over the 14 chest tests
at 1K. The worst single error of 3.7 LSB came from chest_causal_dx3_dy4. The
equalizer figures were taken with 64QAM at 25 dB SNR (1K) and 16QAM at 20 dB
SNR (8K), against a float receiver on the same quantized inputs.

CSI is the cell's signal-to-noise ratio, ``|H|^2 / sigma^2`` as a linear
ratio in IEEE 754 binary16, whose relative step of at most 2^-10 holds from -42.1 dB
to 48.2 dB, so that a noiseless channel (40 dB) and the peaks of a
frequency-selective one stay inside the range. The noise variance comes from the residuals of the continual
pilots away from the band edges, each multiplied by the noise factor that is
loaded with the Wiener bank. The factor is ``1 / (1 + (A_cp / A_col)^2 G)``,
with ``G`` the mean noise gain of the estimate at a continual pilot, the sum
of the squared Wiener coefficients, each times the noise gain of its column's
time filter. The rule and the factors of the project's 6-carrier image are
given in sections 3.5 and 3.6 of the equalizer specification. Without the
factor, CSI would lie 1.0 to 2.3 dB (data) and 1.7 to 3.7 dB (P2) below the
cell's SNR in that image. The float model of the unit test forms the
residual with the same rounding of ``H ref`` to the cell's LSB, so the
contribution of that rounding is not measured against an unrounded
receiver. Against the true SNR of the channel, with estimates formed by the
bank's Wiener filter and the non-causal time filter (Dy 2) at 8K and 25 dB,
the mean CSI of the data cells of symbols 3 to 8, averaged over 20 seeds,
lies -0.01 dB from the true mean SNR in bank 1 (5 % to 95 % of the seeds
-0.19 to +0.13 dB) and -0.12 dB in bank 3 (-0.25 to +0.08 dB), measured by
eq_csi_wiener_8k and eq_csi_wiener_b3_rand. The factor code is rounded to
nearest by the host, an absolute error of at most 2^-16, which is a relative
error of at most 2^-14.8 for the smallest factor of the table set (0.4226)
and below 0.001 dB of CSI.

The Wiener coefficients (``TBL_WIENER``, signed Q1.14) are quantized by the
host before they are loaded. The estimator reference uses the loaded words,
whereas the top-level float receiver uses the float coefficients. The effect
of this quantization is therefore not measured.

2.2 Loops, impulse response and status
--------------------------------------

The points that act on the loops, the impulse response and the status
counters are listed below. The ``bol_trk`` figures are against the
floating-point estimator of that unit on the same bins.

=======================  =====  ===============  ==========  ==========  =====================================  ======================
Point                    Unit   Width, format    Rounding    Saturation  Measured against float                 Test
=======================  =====  ===============  ==========  ==========  =====================================  ======================
Bin power (CP check)     trk    17 bits          truncation  none        every offset found                     trk_cp_1k_r64
Normalized metrics       trk    18 bits          truncation  none        every offset found                     trk_cp_8k_r8
CP product               trk    22 bits          nearest     yes         included below                         trk_est_1k
Derotation angle         trk    12 bits          nearest     wrap        included below                         trk_est_1k
Derotated product        trk    25 bits          nearest     none        included below                         trk_est_1k
Block sum                trk    18 bits          truncation  yes         included below                         trk_est_1k
CORDIC angle             trk    16 bits          nearest     wrap        CPE step within 0.59 mrad (1K),        trk_est_1k
                                                                         3.1 mrad (32K) of the model            trk_est_32k_50ppm
Slope ``e``              trk    32 bits          truncation  yes         drift within 53 LSB (1K), 9.9 LSB      trk_est_1k
                                                                         (32K) of the model                     trk_est_32k_50ppm
Centroid                 trk    16 bits          truncation  none        included in the CPE step               trk_est_1k
Band-centre phase        trk    16 bits          truncation  wrap        within 0.23 mrad of the model          trk_loop
``rho``                  trk    8 bits           truncation  255         within 1 LSB of the model              trk_collapse
Loop errors, outputs     trk    48, 32           truncation  32 bits     exact against the PI equations         trk_loop
CIR sample into memory   fft    16 x 2           none        none        exact                                  none
Tap level                trk    6 bits           truncation  none        1.5 dB steps of the threshold          trk_win_1k
Path delay               trk    16 bits          truncation  yes         exact against the integer formula      trk_win_32k
Correlation sums         chest  48 x 3           truncation  none        not measured                           none
Event counters           csr    16               none        at 0xFFFF   exact below saturation                 csr_regs
Table timeout counter    csr    16               none        at 0xFFFF   exact below saturation                 not measured
=======================  =====  ===============  ==========  ==========  =====================================  ======================

The drift LSB is 2^-28 of a turn per carrier per symbol. The trk_est tests run
at 50 ppm, with 1.88 samples of drift a symbol at 32K. The impulse-response
taps pass the inverse transform, whose figures are given with the twiddle
multiply in section 2.1.

3 Budget
========

3.1 Stage budget
----------------

Every stage of the signal path has one row below, with its error against
floating point at the same point. The figures of ``bol_adc`` and ``bol_rsmp``
were measured again for this account, each in its unit testbench. The other
figures are copied from the unit documents and were not run again. A stage
that the unit tests cannot isolate is measured at the top level in section
3.3.

====================  ==================================  ===================================  ======================
Stage                 Error against float                 How it was measured                  Test
====================  ==================================  ===================================  ======================
ADC quantization and  62.0 dB over 48 MHz, 70.0 dB        complex noise of 3.8 MHz at the      adc_loops
clipping              within 3.8 MHz, no sample clipped   AGC target of -12 dBFS, rounded
                      in 2^20                             and clipped to 12 bits in the test
                                                          script
AGC                   0.06 and 0.12 dB swing while        tuner model, level error and gain    adc_loops,
                      tracking, settled +0.10 and         swing after the fast phase; 420      adc_agc_track,
                      +0.25 dB from the target; word      long blocks of level steps at        t2_mer_noiseless_1k
                      steps equal to the model            ``CTL_AGC_SLOW`` 4; top level in
                                                          section 3.3
DC removal            mean estimate -85 dB of RMS         signal without content within        adc_loops,
                      (no content near DC), centre        100 kHz of DC; centre carriers in    t2_mer_noiseless_1k
                      carriers in section 3.3             the top-level test
IQ correction         image rejection of the mean         0.05 gain and 0.05 rad imbalance,    adc_loops
                      estimate 81.3 and 78.4 dB,          against the applied imbalance, on
                      instantaneous 76.1 and 73.4 dB at   a stimulus without an image of its
                      ``CTL_IQ_SH`` 6                     own; jitter on a real signal at the
                                                          top level in section 3.3
Half-band             83.8 dB SNR                         band-limited noise against the       adc_hb
                                                          float half-band
CORDIC derotator      91.8 dB SNR, 98.0 dB SFDR at        tone against a float rotation        rsmp_derot
                      -3 dBFS
Channel filter        coefficients 84.5 dB, stopband      quantized against float taps,        rsmp_chain,
                      65.8 dB above 5.24 MHz              design check                         rsmp_design
Farrow                62.0 dB SNR for the chain with      whole resampler against a float      rsmp_chain,
                      its 12-bit output, B-spline         chain on the quantized taps;         rsmp_design
                      images 67.4 dB                      images of the float kernel
FFT with block        66.4 dB (1K) to 60.6 dB (32K)       against numpy.fft, lowest of         fft_sqnr_1k to
floating point        forward                             full-scale, low-level and            fft_sqnr_32k
                                                          OFDM-like input
Pilot time filter     included in the whole estimate      the two stages were not measured     chest_* (14 tests)
                                                          apart
Wiener interpolation  whole estimate -65.4 to -69.0 dB    against the estimator reference      chest_* (14 tests)
                      of unit power at 1K                 on the same bins
Reciprocal            largest relative error 1.35e-5      against a float reciprocal           eq_recip
                      (-97.4 dB)
Output rounding       equalized cell -78.6 dB (1K),       against a float receiver on the      eq_cells_64qam_1k,
                      -74.9 dB (8K) of unit power         same quantized inputs                eq_cells_16qam_8k
====================  ==================================  ===================================  ======================

3.2 Sum of the unit figures
---------------------------

The sum adds the error powers of the stages that act as noise on the cells,
on the assumption that they are independent. The derotator figure is already
inside the chain figure of rsmp_chain, which derotates in floating point. The
channel filter coefficients are added, because the chain figure is taken
against the quantized taps. The error power is ``10^(-SER/10)`` in units of
10^-9 of the signal power, and the terms are listed below.

===========================  ===========  ==================  ======================
Term                         SER (dB)     Error power (1e-9)  Test
===========================  ===========  ==================  ======================
ADC quantization, in band    70.0         100.0               adc_loops
Half-band output             83.8         4.2                 adc_hb
Channel filter coefficients  84.5         3.5                 rsmp_chain
Resampler chain, 12-bit out  62.0         631.0               rsmp_chain
Transform, forward           by size      by size             fft_sqnr_1k to
                                                              fft_sqnr_32k
Channel estimate, worst      65.4         288.4               chest_causal_dx6_dy16
Equalized cell, 1K           78.6         13.8                eq_cells_64qam_1k
Equalized cell, 8K           74.9         32.4                eq_cells_16qam_8k
===========================  ===========  ==================  ======================

The first four terms and the estimate add to 1,027.1. The estimate term is the
1K figure at every size, because ``bol_chest`` was run at 1K only. The
equalizer term is the 1K figure at 1K and the 8K figure at every other size.
The sum of the unit figures at every size is listed below.

=====  =============  ==============  ==============  ==============  ==================
Size   Transform SER  Transform term  Equalizer term  Sum (1e-9)      Sum of unit terms
=====  =============  ==============  ==============  ==============  ==================
1K     66.4 dB        229.1           13.8            1,270.0         59.0 dB
2K     65.4 dB        288.4           32.4            1,347.9         58.7 dB
4K     63.6 dB        436.5           32.4            1,496.0         58.3 dB
8K     63.4 dB        457.1           32.4            1,516.6         58.2 dB
16K    62.4 dB        575.4           32.4            1,634.9         57.9 dB
32K    60.6 dB        871.0           32.4            1,930.5         57.1 dB
=====  =============  ==============  ==============  ==============  ==================

This sum is not an end-to-end figure and is no evidence that the MER
requirement is met. It leaves out the loops of ``bol_adc``, the tracking loops
and every interaction between the units, whose errors appear only at the top
level. The one end-to-end noiseless measurement, at 1K in section 3.3, is
about 295 times (24.7 dB) the error of the 1K sum. No end-to-end noiseless
run exists above 1K.

3.3 Top-level measurement at 1K
-------------------------------

t2_mer_noiseless_1k runs the whole block on a noiseless, echo-free 1K channel
with the testbench's DC offset of 0.01 of full scale and IQ imbalance of
0.1 dB and 0.5 degrees. The MER of the output cells against the transmitted
cells is listed below after each change to ``bol_adc`` and after the
centre-carrier correction of ``bol_chest``. The centre carriers of
the table are 419 to 433, the data carriers within seven of the centre
carrier 426, but the damage reaches further (section 3.4).

The requirement of at least 40 dB on a noiseless, echo-free channel is met
at 1K on every symbol type. The last run reaches 45.98 dB on data, 46.01 dB
on the closing symbols and 42.07 dB on P2, run with the command that ``make
test TEST=t2_mer_noiseless_1k`` runs. The P2 figure holds every P2 symbol of
the run, also those of the acquisition frames, which the centre-carrier
correction now measures and corrects (architecture, section 6.4), and the
first-frame P2 symbols of section 3.5. The P2 centre carriers (32.26 dB
against 42.76 dB on the other carriers) still fall short of their
neighbours. The P2 symbol that opens the second frame has no measurement of
its own frame yet and takes the one of the first frame, whose symbols were
transformed before the fractional step, and the first frame's own symbols
are corrected only from their second on. The symbol that opens the third
frame lags the move of the line between frames. Computed offline from the
dumped cells, the centre carriers of these symbols read 22.6 dB (first
symbol of the first frame), 28.2 to 31.1 dB (its later symbols), 20.9 dB and
29.0 dB, and those of every other P2 symbol 35.2 to 48.2 dB. A P2 floor of
42.07 dB costs 0.08 dB of MER at 25 dB SNR against 0.2 dB allowed within the
float receiver. With the correction in the acquisition frames ``t2_awgn_1k`` lies
0.05 dB (data) and 0.02 dB (P2) below the float receiver, and
``t2_mer_echo_1k`` 0.57 dB (data) and 0.16 dB (P2) below it, each run with
the command of its ``make test`` entry. No test measures that requirement
at 32K.

=====================================  ==========  ==========  =============  ============
Chain                                  Data        P2          Data, centre   Data, other
                                                               carriers       carriers
=====================================  ==========  ==========  =============  ============
before the changes                     32.06 dB    27.73 dB    not printed    38.6 dB
AGC held while tracking                32.77 dB    28.50 dB    15.59 dB       42.94 dB
and DC loop with gear                  34.36 dB    27.67 dB    17.29 dB       43.51 dB
and IQ loop with gear                  34.26 dB    27.70 dB    17.22 dB       43.24 dB
and AGC hold, phase gain, restart      34.20 dB    27.67 dB    17.23 dB       42.73 dB
rules
and centre-carrier correction in       45.59 dB    30.80 dB    37.24 dB       46.06 dB
``bol_chest``
and the correction in acquisition      45.98 dB    42.07 dB    38.32 dB       46.34 dB
frames
=====================================  ==========  ==========  =============  ============

The row before the last is the run after the AGC dropout and freeze rules, the doubled
phase-loop gain and the DC and IQ state kept across restarts. Its changes are
within the spread of the earlier rows, as expected of a 17.7 ms run that
has no dropout, FEF or second acquisition. In that run the top-level float
receiver printed 43.29 dB (data) and 42.86 dB (P2) beside the DUT, not the
figures of the next paragraph, and the cause of the difference was not looked into.

The float receiver reaches 55.72 dB (data) and 50.51 dB (P2) on the same
samples. It is given the testbench's DC, IQ and tuner gain exactly and shares
the interpolation error of the algorithm. The frame-closing symbol is not
present in this test, so the closing symbols were not measured.

The centre and other carriers of the first row were computed offline from
the dumped cells, in the same way as the later rows print them. The error of
the data cells further than 25 carriers from the centre was decomposed
offline from the dumped cells of the last run, by a least-squares fit per
symbol on the transmitted cells, with a script that is not part of the
project. The parts are listed below.

=============================================  ============  ===================================
Part                                           Level         Origin
=============================================  ============  ===================================
whole error                                    -45.9 dB      all stages
image, per symbol                              -50.8 dB      blind IQ estimate over a few ms
leakage from the neighbouring carriers         -53 dB        residual carrier offset of about
                                                             0.0013 carriers
rest, white between carriers                   -49.1 dB      not attributed
=============================================  ============  ===================================

The leakage matches the fractional offset of 0.0011 to 0.0013 P1 spacings that
the DUT's P1 reports against 0 sent, which the carrier loop had not removed.
The rest lies about 10 dB above the sum of section 3.2 and was not traced to a
stage in that run. The taps of section 3.6 now measure the stages at the top
level.

The data error of 34.26 dB of the fourth row is made up as follows, from the
printed figures of that run and about 757 data carriers per 1K symbol:

* the centre carriers 419 to 433 at 17.2 dB, about 15 carriers;
* the data carriers 8 to 25 from the centre, about 32 carriers at about
  -33 dB, derived as the difference between the 43.24 dB of all other
  carriers and the -45.9 dB of those beyond 25;
* the carriers beyond 25 at -45.9 dB, of which -49.1 dB is not attributed.

The centre carriers dominate. P2 lies 22.8 dB below the float receiver
(50.51 dB), and no stage of this account explains that gap.

3.4 Stages that the budget points to
------------------------------------

The AGC set the floor near 40 dB. Its loop moved the tuner gain word by one
or two words every few 256-sample blocks, and each step is a level step of
0.72 % inside a symbol, which the time filter of the channel estimate does
not follow. The float receiver was not affected, because it divides the tuner
gain out exactly. Run offline on the same ADC samples with a constant gain in
place of the tuner gain, it reached 39.5 dB (P2) and 40.8 dB (data). ``bol_adc`` now tracks on 65,536-sample blocks with a dead
band of two words, and the word holds after the fast phase.

The DC loop removes the signal's own line at DC together with the ADC offset,
and the centre carriers stay near 17 dB. No blind loop in ``bol_adc`` can
separate the two at a zero carrier offset (bol_adc ADC Front End, section
2.2). The damaged centre pilot is then spread by the Wiener frequency
interpolation of ``bol_chest`` over carriers 8 to 25 from the centre, which
reach about 33 dB. A repair must therefore restore the centre pilot, or leave
it out, before the interpolation. The pilot-aided correction of the
architecture (section 6.4) restores it from the first P2 of the locked
configuration on. The data carriers 419 to 433 then reach 37.24 dB against
46.06 dB for the others, and the estimate tap reads 39.43 dB at the centre
carriers of data symbols (last row of the table of section 3.3). What limits
the centre carriers to 37 dB was not found. The acquisition frames keep the
line.

The blind IQ estimate has averaged only a few milliseconds of signal when the
test measures, and its image follows the statistics of that signal from
symbol to symbol. The per-symbol image was -52 dB before the IQ loop had a
gear and -51 dB with it, which is the limit given in bol_adc ADC Front End,
section 2.3, for that averaging time. The gear lowers it further as it proceeds towards
its tracking constant, which this 18 ms test does not reach.

3.5 Stages not in the sum
-------------------------

The following stages of the signal path are not in the sum of section 3.2:

* The DC, IQ and AGC loops of ``bol_adc``, whose errors are measured at the
  top level in section 3.3.
* The quantization of the Wiener coefficients to Q1.14.
* ``bol_chest`` at any size other than 1K, and ``bol_eq`` at 16K and 32K.
* The tracking loops, whose figures are phase, slope and level errors
  (section 2.2).
* The MER word at saturation.

3.6 Error budget at the accuracy taps
-------------------------------------

The budget below is measured at the top level, at the taps that the
testbench and the float receiver share (verification plan, section 3). Each
figure is a signal-to-error ratio in dB at the tap in the noiseless test of
the size named, ``make test TEST=t2_mer_noiseless_1k`` to ``_8k``, which
print the ``tap`` lines. The block and the receiver run on the same ADC words,
so a stage that acts on both alike, such as the ADC quantization, cancels at
the taps and is given from its unit test. The front-end and resampler taps
split their error into a DC part, an image part and the rest, after the best
short filter of the receiver's stream. The rest holds every error that
neither a filter, a constant nor a conjugate filter follows (quantization,
rounding, gain steps and loop jitter). Where the receiver has a figure of its
own at the tap, it is given in parentheses.

The stages are listed below with the tap that measures them.

===================================  ===================  ===========  ===========  ===========  ===========  ======================
Stage                                Tap, part            1K           2K           4K           8K           Measured by
===================================  ===================  ===========  ===========  ===========  ===========  ======================
ADC quantization and clipping at     none, common to      70.0         70.0         70.0         70.0         adc_loops (test script,
the AGC target                       both                                                                     in band)
DC removal                           front end, DC        40.5         50.3         52.0         47.3         t2_mer_noiseless_*
IQ correction                        front end, image     49.4         36.5         47.6         52.8         t2_mer_noiseless_*
Half-band, AGC steps, 16-bit         front end, rest      72.1         74.7         75.1         67.7         t2_mer_noiseless_*
output
CORDIC, channel filter, Farrow and   resampler, rest      55.6         58.6         60.6         58.3         t2_mer_noiseless_*
12-bit output
Carrier offset left by the           resampler, offset    +19.3 Hz     -14.8 Hz     +33.8 Hz     +7.7 Hz      t2_mer_noiseless_*
tracking loops                       (leakage)            (48.1)       (44.5)       (31.2)       (38.0)
FFT with block floating point        transform, P2        44.9 (69.2)  35.4 (69.4)  29.9 (69.8)  36.7 (50.6)  t2_mer_noiseless_*
Pilot time filter and Wiener         estimate, data       37.5 (49.0)  36.7 (55.5)  33.3 (55.2)  35.3 (51.1)  t2_mer_noiseless_*
interpolation                        estimate, P2         34.8 (49.9)  35.6 (54.6)  30.4 (55.0)  35.4 (49.5)
Reciprocal and output rounding       cell, data           35.0 (53.8)  33.5 (55.4)  29.9 (55.1)  35.6 (48.8)  t2_mer_noiseless_*
                                     cell, P2             29.1 (49.8)  27.7 (54.5)  24.4 (54.9)  21.7 (47.9)
                                     cell, closing        34.4 (54.2)  33.5 (55.2)  29.3 (55.2)  35.3 (48.2)
===================================  ===================  ===========  ===========  ===========  ===========  ======================

The leakage in parentheses is ``(pi e)^2 / 3`` for the printed offset ``e``
in carriers, computed and not measured. Each tap holds every stage before
it, so only the front-end and resampler parts are a single stage. The
transform, the estimate and the cell are not separable at this floor from the
stages before them. Their unit figures lie far below it: 66.4 dB (1K) to
63.4 dB (8K) for the transform (fft_sqnr_1k to fft_sqnr_8k), -65.4 dB for the
whole estimate at 1K (chest tests) and -74.9 dB and below for the reciprocal
and the output rounding (eq_recip, eq_cells_64qam_1k, eq_cells_16qam_8k).
The receiver's own transform figure (about 69 dB on P2) is the testbench
signal against the frame mean, and its estimate figure (about 55 dB) is the
interpolation error of the algorithm.

The budget points to three stages, none of which is a width or rounding
choice:

* The IQ loop of ``bol_adc`` leaves an image of 36.5 dB (2K), 47.6 dB (4K)
  and 49.4 dB (1K) below the signal. It converges to the improperness of
  the signal itself at a zero carrier offset, which depends on the pilots of
  the frame (bol_adc ADC Front End, section 2.3). These figures were
  measured with the blind loop alone. The image mode of the loop, which
  takes the image measured after the transform from lock on, brought the
  front-end tap of ``t2_mer_noiseless_2k`` from 38.5 dB before lock to
  43.4 dB at the end of the run (known issues, section 1).
* The carrier offset that the P1 fraction leaves is not removed by
  ``bol_trk`` within the run (0.0151 carriers at 4K, 31.2 dB of leakage). At
  a fixed offset in Hz the leakage grows with the size. The P2 symbols of
  the first frame are equalized before the pull-in, with the whole P1
  fraction error (0.0078 P1 spacings, 0.062 carriers at 8K), and reach
  15.4 dB at 8K. They set the P2 figure of the cell row, which holds every
  P2 symbol on the L1 port, while the taps hold whole frames only.
* The DC loop removes the signal's own line at DC, which damages the centre
  carrier and, through the Wiener interpolation, its neighbours. The centre
  carriers of the estimate read 20.9 dB at 1K, 28.0 dB at 2K, 29.9 dB at 4K
  and 18.6 dB at 8K on data symbols (section 3.4). With the centre-carrier
  correction of ``bol_chest`` they read 39.43 dB at 1K and 35.14 dB at 2K
  (``t2_mer_noiseless_1k`` and ``t2_mer_noiseless_2k``), and with the
  correction extended to the acquisition frames 40.32 dB at 1K and 38.17 dB
  at 2K. 4K and 8K were not run again.

The fixed-point rests lie at 67.7 dB and better after the front end and at
55.6 dB and better after the resampler, whose 12-bit output dominates, so no
stage was widened, rounded or rescaled. The end-to-end figure stays below
40 dB until the three stages above are corrected (architecture, section 6.4,
and the tracking specification). With the centre-carrier correction the
requirement is met at 1K on every symbol type, and it is not met at 2K, 4K
and 8K. 16K and 32K were not measured with the taps.

4 P1 and GI Branches
====================

4.1 P1 branch
-------------

The P1 branch runs beside the signal path on the 12-bit elementary-rate
stream. Its quantization points are listed below, with the P1 job of the
transform and the conversion of the decoded offset to the derotator word in
``bol_ctl``. The ``bol_p1`` figures compare the unit with a floating-point
C-A-B detector on the same 12-bit stream in p1_awgn (100 frames, AWGN 0 dB).

==============================  =====  ===================  ==============  ============  ==================================  ================
Point                           Unit   Width, format        Rounding        Saturation    Measured against float              Test
==============================  =====  ===================  ==============  ============  ==================================  ================
Delayed product                 p1     25 bits to 17        truncation      none needed   joint with the rows below           p1_awgn
Shift phasor                    p1     Q1.15, 16 bits       nearest         none          joint with the rows below           p1_awgn
Running sums ``S``              p1     44 bits              exact           none needed   joint with the rows below           p1_awgn
Energy ``E_r``                  p1     36 bits              exact           none needed   joint with the rows below           p1_awgn
Normalized sums                 p1     18 bits              truncation      yes           joint with the rows below           p1_awgn
Combined product to CORDIC      p1     27 bits              truncation      none needed   joint with the rows below           p1_awgn
CORDIC angle and magnitude      p1     16 steps, 30 bits    truncation      none          frac rms 0.0198 against 0.0199      p1_awgn
Metric ``mu``                   p1     U1.15                truncation      65,535        timing rms 20.0 against 20.0        p1_awgn
Metric history                  p1     16 bits, group of 4  maximum         none          included in the timing row          p1_awgn
Angle at the group maximum      p1     8 bits               nearest         wraps         included in the timing row          p1_awgn
P1 phase                        fft    15 bits              round to 2^-15  wraps         67.4 dB, with the P1 rotator        fft_sqnr_1k
                                                            turn
P1 rotator output               fft    16 x 2               half up, 3      yes, unused   67.4 dB, with the P1 phase          fft_sqnr_1k
                                                            fraction bits
Bin limit and scale             p1     17 bits signed       truncation      at ``L``      not measured                        none
Gap sums                        p1     26 bits              exact           none needed   not measured                        none
Gap sums before squaring        p1     16 bits              truncation      yes           not measured                        none
Offset to derotator word        ctl    48 bits              floor           none          below one LSB of the derotator      none
                                                                                          word, by construction
==============================  =====  ===================  ==============  ============  ==================================  ================

The frac figure is the rms total offset error in P1 spacings and the timing
figure the rms timing error in samples, each for the unit against the float
detector. The fixed-point detector matches the float timing error and lies
within 0.0001 spacings of the float offset error. The decode path
has no floating-point reference in the tests. ctl_sequence checks the
derotator word against an independent 128-bit model for five offsets.

The detection results are listed below. They are measured on the fixed-point
unit alone, so they do not separate quantization from the algorithm.

================  ================================================  ============  ======
Test              Condition                                         Found         Target
================  ================================================  ============  ======
p1_awgn           AWGN 0 dB                                         100 of 100    99
p1_cw_dc          CW at DC at signal power, AWGN 0 dB               100 of 100    99
p1_cw_used        CW on a map carrier at signal power, AWGN 0 dB    99 of 100     99
p1_cw_unused      CW on an unused carrier at signal power,          100 of 100    99
                  AWGN 0 dB
p1_sfn_300        0 dB echo at 300 samples, AWGN 0 dB               98 of 100     95
p1_sfn_512        0 dB echo at 512 samples, AWGN 0 dB               98 of 100     95
p1_noise          noise at the signal level in place of every P1    0 detections  none
================  ================================================  ============  ======

4.2 GI branch
-------------

The guard-interval metric of ``bol_gi`` runs on the same stream during
acquisition. Its quantization points are listed below. The figures compare the
quality ``q`` of every evaluated peak with a floating-point ``2|P|/E`` over the
same samples, as the largest difference.

======================  =====  ==========  =============  ==========  ======================================  ==========================
Point                   Unit   Width       Rounding       Saturation  Measured against float                  Test
======================  =====  ==========  =============  ==========  ======================================  ==========================
Products and terms      gi     25 bits     exact          none        exact                                   all metric tests
Sliding sums            gi     40 bits     exact          none        exact                                   all metric tests
``|P|``                 gi     40 bits     approximation  none        within 3 % by construction              not measured alone
Weight ``rho E / 2``    gi     40 bits     floor          none        not measured                            none
Quality ``q``           gi     Q0.12       floor          4,095       0.0133 (AWGN 15 dB), 0.0111 (3 dB)      gi_metric_dvbt_awgn,
                                                                                                              gi_metric_dvbt_2k_low_snr
Average ``rho``         gi     Q0.12       floor shift    none        not measured                            none
======================  =====  ==========  =============  ==========  ======================================  ==========================

The sliding sums cannot overflow, because 8,192 terms of at most 2^24 fit in
37 bits. The detection results of the metric tests are listed below.

==============================  ==============================================  ==========================
Test                            Signal and hypotheses                           Result
==============================  ==============================================  ==========================
gi_metric_dvbt_awgn             1K, 1/8, 15 dB, seven hypotheses of 1K and 2K   1K 1/8 found, q 0.964
gi_metric_dvbt_2k_low_snr       2K, 1/32, 3 dB, six hypotheses                  2K 1/32 found, q 0.751
gi_metric_dvbt_echo_adapt       1K, 1/4, 0.9 echo at 200 samples                ``L`` shrinks 256 to 96,
                                                                                1K 1/4 found, q 0.877
gi_metric_t2_confirm            1K, 1/4, 12 dB, S2 gives 1K, 2K hypotheses      only 1K hypotheses run,
                                listed                                          1K 1/4 found, q 0.948
==============================  ==============================================  ==========================

Each metric test also compares every period evaluation and the result with the
bit-exact model ``dv/unit/gi/gi_metric_model.py``. The metric is not tested
with eight hypotheses at the full elementary rate.
