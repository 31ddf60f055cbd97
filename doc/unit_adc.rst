==========================
bol_adc ADC Front End
==========================

1 Function
==========

``bol_adc`` takes one complex sample of ``ADC_W`` bits per ADC clock (48 MHz)
into the core clock through an asynchronous FIFO, removes DC, corrects IQ
gain and phase blindly, measures power for the tuner AGC, and decimates by two
in a half-band filter. The output is a 24 MS/s stream of 16-bit samples with
valid/ready. ADC full scale maps to 16-bit full scale: the ADC word is
placed in the upper ``ADC_W`` bits and the lower ``16 - ADC_W`` bits are zero,
and the half-band has unity gain at DC.

The ports are listed below.

====================  =====  =========  ==============================================
Port                  Dir    Width      Description
====================  =====  =========  ==============================================
``adc_clk``           in     1          ADC clock, 48 MHz
``adc_rst_n``         in     1          ADC domain reset, asynchronous, active low
``adc_i``, ``adc_q``  in     ADC_W      two's complement ADC samples, ``adc_clk``
``clk``, ``rst_n``    in     1          core clock and synchronized core reset
``ctl_vec``           in     1024       control vector (DC, IQ and AGC fields)
``ctl_restart``       in     1          returns DC, IQ and AGC loops to nominal
``ctl_agc_fast``      in     1          AGC and DC loops acquire while high
``ctl_fe_freeze``     in     1          holds every loop
``adc_out_*``         out    16         24 MS/s stream, valid/ready
``tuner_gain``        out    10         tuner gain word, 1/16 dB per LSB
``adc_sig_present``   out    1          samples are arriving
``adc_ev_ovf``        out    1          one pulse per sample lost to FIFO overflow
``adc_stat``          out    64         status word, section 5
====================  =====  =========  ==============================================

2 Algorithm and Pipeline
========================

2.1 Crossing
------------

The FIFO has eight entries held in flops of the ADC domain. Gray pointers
cross through ``bol_sync2``. Both resets are combined, so either one asserts
both sides at once and each side is released by its own ``bol_rst_sync``.
The write side writes only after it has seen the read side out of reset
through a synchronizer, so samples arriving while either side is in reset are
discarded. A sample that finds the FIFO full is dropped and advances a four-bit Gray
count of drops in the ADC domain, which crosses to the core domain through
``bol_sync2``. The core side adds the difference between successive values to
the overflow count and issues one ``adc_ev_ovf`` pulse per dropped sample, at
most one per cycle, from a six-bit count of pending events. Drops that arrive
closer together than the synchronizer latency are therefore all counted. The
count is exact while fewer than 16 drops fall within one core cycle and fewer
than 63 events are pending, which holds whenever the core clock is faster than
the ADC clock. A bound checker asserts that the pending count never saturates.
Drops that have not reached the core side when a reset of either domain
asserts are lost with the FIFO contents, because that reset clears both sides.

``adc_sig_present`` falls 512 core cycles after the last write seen on the
core side, and is held low for 512 cycles after an overflow, so firmware sees
a loss of signal. The core side must have at least six core cycles per ADC
sample for the half-band to keep up.

2.2 DC removal
--------------

Each part subtracts its DC estimate, and the estimate integrates the corrected
sample with a constant ``2^-s``. While ``ctl_agc_fast`` is high, and for
``2^12`` samples (four time constants) after it falls, the loop acquires with
``s = 10`` (time constant 21 us). Then ``s`` grows by one after every ``2^s``
samples until it reaches the tracking value ``CTL_DC_SH + 14``. Until then the
estimate is close to the running mean of the samples since acquisition. The
hold at the acquisition constant lets the start value decay first, because a
running mean would keep it with a weight that falls only as ``1/t``. The accumulator has 30 fraction bits, so no
step is lost at the largest shift.

The loop also removes the signal within its noise bandwidth around DC, which
is ``B = 48 MHz * 2^-s / 2`` (two-sided). With OFDM that error lands on the
centre carrier, and its power relative to that carrier is about ``B / df`` for
a carrier spacing ``df`` (elementary rate 64/7 MHz). The residual at the end
of the gear is listed below for the firmware value of 10 and the largest
value of 15. It is computed from the loop constant and was not measured. The
gear takes ``2^(CTL_DC_SH + 14)`` samples, 0.35 s for ``CTL_DC_SH`` of 10 and
11 s for 15.

=====  ==========  =====================================  =====================================
Size   ``df``      ``CTL_DC_SH`` = 10, ``B`` = 1.43 Hz    ``CTL_DC_SH`` = 15, ``B`` = 0.045 Hz
=====  ==========  =====================================  =====================================
1K     8,929 Hz    -38.0 dB                               -53.0 dB
2K     4,464 Hz    -35.0 dB                               -50.0 dB
4K     2,232 Hz    -31.9 dB                               -47.0 dB
8K     1,116 Hz    -28.9 dB                               -44.0 dB
16K    558 Hz      -25.9 dB                               -41.0 dB
32K    279 Hz      -22.9 dB                               -38.0 dB
=====  ==========  =====================================  =====================================

These residuals hold for a signal with a continuous spectrum at DC. A T2
signal received without a carrier offset also carries a spectral line at DC.
The pilots and P1 repeat every frame, so the mean of the signal over a frame
is not zero. In the ADC samples of t2_mer_noiseless_1k, analysed offline with
the true offset removed, the mean of each frame is 39.4 to 41.0 dB below the
signal RMS, which is about 11 dB below the power of one 1K carrier. A blind loop cannot separate this line from the ADC offset, so the
running mean and the tracking loop both remove it, and the centre carrier
loses its mean value. The narrow tracking loop only slows this down. The
requirement that the centre carrier equalizes like its neighbours is
therefore not met by ``bol_adc`` alone at a carrier offset below a few loop
bandwidths, and it needs a pilot-aided estimate of the residual on the centre
carrier after the transform (see the known issues). In t2_mer_noiseless_1k the
data carriers 419 to 433 reach 17.2 dB MER against 43.2 dB for the other
carriers.

2.3 IQ correction
-----------------

I is the reference. Q is replaced by ``g * Q - p * I``, with ``g`` and ``p``
in Q2.16. ``g`` integrates ``I^2 - Q^2`` and ``p`` integrates ``I * Q`` of the
corrected samples, each with the constant ``2^-s``, so the corrected parts
have equal power and no correlation. The loop gears down like the DC loop,
from ``s = 10`` to the tracking value ``CTL_IQ_SH + 10``. At the AGC target
the error of each loop is about ``2^-4`` of its coefficient error, so every
shift is held 16 times longer than in the DC loop, ``2^(s + 4)`` samples, and
the acquisition constant for ``2^16`` samples after ``ctl_agc_fast`` falls.
The accumulators have 40 fraction bits, so the steps at the largest shift are
not biased by truncation.

A blind estimate is limited by the statistics of the signal that it has
averaged. After ``T`` seconds of a signal of bandwidth ``B`` the image of the
estimate is about ``-10 log10(4 T B)`` dB, so about -52 dB after 5 ms of an
8 MHz channel. The gear reaches ``2^-20`` at the firmware value of 10 after
about 0.7 s.

2.4 AGC
-------

The power ``I^2 + Q^2`` of the DC-corrected samples is summed over blocks of
256 ADC samples (5.3 us) while ``ctl_agc_fast`` is high and over blocks of
65,536 samples (1.37 ms) while it is low. A change of mode drops the running
block. At the end of a block the sum and the target power ``CTL_AGC_TGT^2``
times the block length pass the same piecewise-linear log2 (leading one and
eight mantissa bits). The gain word moves by 48 words per log2 unit of error
(3.01 dB), shifted right by ``CTL_AGC_FAST`` or ``CTL_AGC_SLOW``. One block of
delay in the loop and a fast shift of 1 (loop gain 0.5) keep the loop stable
with a tuner that settles within a few microseconds.

While tracking, the word holds unless the error of a long block exceeds two
words (0.125 dB). Every step of the word is a level step inside an OFDM symbol
that the time filter of the channel estimate does not follow, and a step of
one word (0.72 % in amplitude) limits the MER of the symbols around it to
about 43 dB. The ADC samples that t2_mer_noiseless_1k writes were analysed
offline with the tuner gain divided out. The power of a 256-sample block has a
spread of 0.70 dB (standard deviation), and a loop on such blocks moved the
word by one or two words every few blocks. A 65,536-sample block has a spread
of 0.048 dB (largest deviation 0.08 dB), inside the dead band. The
tracking time constant is ``2^CTL_AGC_SLOW`` long blocks, 22 ms for a shift of
4.

``CTL_AGC_TGT`` is the RMS of the complex sample ``sqrt(E[I^2 + Q^2])`` in
16-bit output LSBs (8192 is -12 dBFS). The gain word is limited to 0 to 1023
and its nominal value is 512 (32 dB).

2.5 Half-band
-------------

The half-band has 15 taps from a least-squares design with a 3.9 MHz
passband. Its coefficients in Q1.15 are -61, 486, -2116, 9884 and the centre
16384 (``run.py`` in the unit tests designs the float filter). A job per
output folds the five symmetric terms over one pair of multipliers, about ten
core cycles against 16.7 available. Samples wait in a 32-entry buffer, and a
credit of six samples in flight stops the FIFO reads before the buffer could
overwrite a sample that a running job still reads.

3 Fixed-Point Table
===================

The quantization points and their measured contribution are listed below.
Every figure was measured at -12 dBFS against the float model of the test.

===========================  ==========  ==========  ==========  ============================  ================
Point                        Width       Rounding    Saturation  Contribution                  Measured by
===========================  ==========  ==========  ==========  ============================  ================
ADC input to 16 bits         16          exact       none        none                          by construction
DC-corrected sample          16          exact       yes         not measured alone            adc_loops
DC estimate                  16 + 30     truncation  none        -85 dB residual (mean)        adc_loops
IQ-corrected Q               16          nearest     yes         not measured alone            adc_loops
IQ estimates g, p            Q2.16,      truncation  yes         see section 4                 adc_loops
                             46-bit
                             accumulator
Drop count, pending events   4, 6        exact       6 bits      exact                         adc_fifo
Half-band coefficients       Q1.15       nearest     none        82.8 dB stopband              adc_hb
Half-band output             16          nearest     yes         83.8 dB SNR against float     adc_hb
AGC log2                     Q6.8        truncation  none        within the 0.125 dB dead      adc_loops
                                                                 band
AGC block sum                32 + 16     exact       none        exact                         by construction
===========================  ==========  ==========  ==========  ============================  ================

4 Tests
=======

The tests are listed below with the figures of the last run.

===========  ==================================================================  =====================
Test         Checks                                                              Result
===========  ==================================================================  =====================
adc_fifo     counter stream at ADC/core ratios 48/400, 40/400, 62/400 and        pass
             48/300 MHz, ADC_W 10, 12 and 14, random initial state, Verilator;
             six ADC and six core resets alone in traffic, output stalls that
             overflow, and a phase with a 40 MHz core clock in which several
             drops fall within one core cycle; every popped sample follows
             the previous one, the samples lost in gaps equal the
             ``adc_ev_ovf`` pulses and the status count, the first sample
             after a reset is newer than the release, presence follows a long
             ADC reset
adc_hb       tone response against the float design, stopband rejection,         deviation 0.0007 dB,
             error against the float half-band on band-limited noise             82.8 dB, 83.8 dB
adc_loops    tuner model with 2 us delay and 1 us settling, start 15 dB low      pass, see below
             and 10 dB high, 0.05 gain and 0.05 rad phase imbalance, DC of
             40 and -25 LSB, 800,000 ADC samples, ``CTL_AGC_SLOW`` of 1
===========  ==================================================================  =====================

In adc_loops the AGC settles +0.10 and +0.25 dB from the target with 0.06 and
0.12 dB of gain swing while tracking (target 0.5 dB each). The mean DC
estimate is within -86.1 and -84.6 dB of the applied offset. The image
rejection of the mean IQ estimate is 69.0 dB and 68.8 dB against a target of
55 dB, and the instantaneous image rejection at ``CTL_IQ_SH`` of 6 is 68.9 and
68.6 dB.

A finite noise record has an image of its own, about 50 dB down over the
samples that the IQ estimate averages, enough to bias the mean estimate by
the same amount. The stimulus is therefore corrected with a complex-conjugate
term on every block of 4,096 samples, so that its own image vanishes, and the
estimate is compared with the applied imbalance alone. For the same reason the
instantaneous figure does not contain the jitter that a real signal causes
(section 2.3), which is measured at the top level in the fixed-point account.
The DC test signal has no content within 100 kHz of DC, so it measures the
loop and not the signal near DC. The test also prints the error of 12-bit
rounding and clipping at the AGC target, computed in the test script on
3.8 MHz noise: 62.0 dB over 48 MHz and 70.0 dB within 3.8 MHz, with no sample
clipped in 2^20.

5 Status Word
=============

The fields of ``adc_stat`` are listed below.

=========  ==================================================================
Bits       Field
=========  ==================================================================
[9:0]      tuner gain word
[21:10]    DC estimate of I, 16 output LSBs per LSB, signed
[33:22]    DC estimate of Q, 16 output LSBs per LSB, signed
[43:34]    ``g - 1``, 2^-12 per LSB, signed, saturated
[53:44]    ``p``, 2^-12 per LSB, signed, saturated
[63:54]    overflow count since the core reset, saturating
=========  ==================================================================
