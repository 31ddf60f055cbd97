==========================
bol_adc ADC Front End
==========================

1 Function
==========

``bol_adc`` takes one complex sample of ``ADC_W`` bits per ADC clock (48 MHz)
into the core clock through an asynchronous FIFO, removes DC, corrects IQ
gain and phase blindly or, in lock, from the image measured after the
transform, measures power for the tuner AGC, and decimates by two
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
``ctl_restart``       in     1          returns the AGC to nominal, section 2.6
``ctl_agc_fast``      in     1          fast AGC blocks, DC and IQ gear paused
``ctl_fe_freeze``     in     1          holds the AGC, DC and IQ loops
``ctl_lock``          in     1          channel in LOCK (``ctl_out_en``), sections 2.2, 2.3
``img_valid``         in     1          image report of ``bol_chest``, one pulse a data symbol
``img_use``           in     1          the report passed the derotator frequency gate
``img_log2``          in     4          ``log2 N`` of the measured symbol
``img_re``            in     16         ``Re E[s^2] / E[|s|^2]`` after the transform, Q1.15
``img_im``            in     16         ``Im E[s^2] / E[|s|^2]`` after the transform, Q1.15
``adc_out_*``         out    16         24 MS/s stream, valid/ready
``tuner_gain``        out    10         tuner gain word, 1/16 dB per LSB
``adc_sig_present``   out    1          samples are arriving, section 2.1
``adc_agc_burst``     out    1          AGC in burst mode, section 2.4
``adc_ev_ovf``        out    1          one pulse per sample lost to FIFO overflow
``adc_stat``          out    64         status word, section 5
====================  =====  =========  ==============================================

2 Algorithm and Pipeline
========================

2.1 Crossing
------------

The FIFO has eight entries held in flops of the ADC domain. Gray pointers
cross through ``bol_sync2``. The core reset asserts both sides at once,
through a ``bol_rst_sync`` in each clock domain, and clears the pointers and
the drop count together.

An ADC reset clears no flop of the FIFO. Flops that it cleared between two
edges would change inside the capture window of the flops behind them, which
it does not reset: the half-band credit and ``in_valid_s0`` on the core side,
the drop count on the ADC side. The core side takes the ADC reset through a
``bol_rst_sync`` and a ``bol_sync2`` on core edges and closes. A closed core
side offers no sample and moves its read pointer to the write pointer it
sees, which discards the contents. No sample is popped from the third core
rising edge after the ADC reset asserts, or the fourth if the first
synchronizer flop resolves late. As it closes, the core side toggles a stop
request that crosses to the write side. The write side stops writing two or
three ADC edges later and returns the toggle as its acknowledge at the first
ADC edge with no write, so its write and drop enables change only on ADC
edges. Samples of those edges are discarded by the flush, and a drop among
them is counted, because it lost a sample. A request toggles only after the
previous one was acknowledged, so a second ADC reset soon after the first
never takes the acknowledge of the first.

Whether the core side is open is held in one core-domain flop (``rd_open_q``
of ``bol_adc_fifo``, brought out as ``rd_open``). The core reset clears it,
and an ADC reset clears it at the edge from which no sample is popped. It is
set again once the ADC reset has ended and the acknowledge matches the
request, one cycle later still, because the last write pointer can cross one
edge after the acknowledge. The core side offers a sample only while it is
open. The flop crosses to the ADC domain through ``bol_sync2``, and the write
side takes a sample into its input register only while that copy is high and
no stop request is pending. The first sample after the core side opens is
therefore taken at the third ADC rising edge after it opens (the fourth if
the first synchronizer flop resolves late).

A sample that finds the FIFO full is dropped and advances a four-bit Gray
count of drops in the ADC domain, which crosses to the core domain through
``bol_sync2``. The core side adds the difference between successive values to
the overflow count and to a six-bit count of pending events, and issues one
``adc_ev_ovf`` pulse per dropped sample, at most one per cycle. A drop reaches
the overflow count and the pending count at the third core rising edge after
the ADC edge that dropped it, or at the fourth if the first synchronizer flop
resolves late, and its pulse follows in that cycle or later. Drops that arrive
closer together than the synchronizer latency are all counted.

The counts are exact under two conditions, and their outcomes beyond them are
listed below. Both hold whenever the core clock is faster than the ADC clock.

=========================================  ==========================================================
Condition                                  Outcome when it is not met
=========================================  ==========================================================
at most 15 drops between two core rising   the difference wraps modulo 16 and drops are lost from
edges (core clock above 3 MHz at 48 MHz)   both counts
fewer than 63 events pending               the pending count holds at 63 and drops beyond it give no
                                           pulse, while the overflow count still takes them; a bound
                                           checker asserts that 63 is never reached
overflow count below 1023                  the count holds at 1023 until a core reset
=========================================  ==========================================================

The pending count grows only while drops arrive faster than one per core
cycle. With the output stalled and the core at 40 MHz against a 48 MHz ADC it
grows by 8 per microsecond and saturates after about 7.9 us, so a core clock
slower than the ADC clock is outside the conditions of the table.

The resets act on the counts as listed below.

==============================  =============================================================
Reset                           Drop counts
==============================  =============================================================
ADC domain alone                discards the FIFO contents and keeps the Gray count of drops
                                on both sides, so every drop made before the write side
                                stops is counted, at the third or fourth core rising edge
                                after its ADC edge. The overflow count (``adc_stat[63:54]``)
                                and the pending events are kept, and pulses for pending
                                events continue during the reset.
core domain                     clears both sides of the FIFO, the overflow count and the
                                pending events, so drops not yet pulsed are lost
==============================  =============================================================

Because both sides of the Gray count are cleared together by the core reset,
and the drop enable changes only on ADC edges, a reset never adds false drops
and an ADC reset never loses one. The loops of sections 2.2 to 2.4 hold while no samples arrive, and
the running AGC block continues with the first sample after an ADC reset.

``adc_sig_present`` falls 512 core cycles after the last write seen on the
core side, and is held low for 512 cycles after an overflow. It is also low
while the core side is closed and until the first write seen after it opens.
Every ADC reset that the core side takes, however short, therefore lowers
``adc_sig_present`` from the fourth core rising edge after the reset asserts
(the fifth if the first synchronizer flop resolves late), and ``bol_ctl``
reports a loss of signal and restarts acquisition. The core side must have
at least six core cycles per ADC sample for the half-band to keep up.

2.2 DC removal
--------------

Each part subtracts its DC estimate, and the estimate integrates the corrected
sample with a constant ``2^-s``. After a core reset, or after ``CTL_DC_EN`` is
set, the loop starts from zero with ``s = 10`` (time constant 21 us) and
holds it for ``2^12`` samples (four time constants). Then ``s`` grows by one
after every ``2^s`` samples until it reaches the tracking value
``CTL_DC_SH + 14``. Until then the estimate is close to the running mean of
the samples since the start. The hold at the start constant lets the start
value decay first, because a running mean would keep it with a weight that
falls only as ``1/t``. The accumulator has 30 fraction bits, so no step is
lost at the largest shift. The gear takes ``2^(CTL_DC_SH + 14)`` samples,
0.35 s for ``CTL_DC_SH`` of 10 and 11 s for 15.

The estimate and the gear describe the ADC and not the signal, so
``ctl_restart`` keeps them. While ``ctl_agc_fast`` is high the estimate keeps
integrating with its present constant, but the gear counter pauses, so the
first hold after a reset counts only samples taken with the AGC slow. Firmware
that retunes the tuner or changes the ADC clears ``CTL_DC_EN`` for at least
one core cycle and sets it again, which starts the loop as after reset. While
the enable is low the estimate is zero and no correction is applied.

The gear ends at lock. In the first cycle with ``ctl_lock`` high and
``ctl_fe_freeze`` low, ``s`` is set to ``CTL_DC_SH + 14`` and stays there
when lock is lost. An enable that is low at any time during the present lock
is the exception. When it is set again the loop starts from zero and
the gear runs the law above, as after a reset, and takes the tracking value
at the end of the law or in the first cycle with ``ctl_lock`` high and
``ctl_fe_freeze`` low after ``ctl_lock`` has been low, whichever comes
first. The tracking value set at once would leave a 1 % ADC offset in the
output for about 1 s, whereas the law removes it within 1 ms. The running mean also takes in the mean of the pilots on
the centre carrier (see below), which follows the signal level while the ADC
offset does not. During the gear a level step therefore moves the line left
at the centre carrier with the time constant of the present ``s``, which is
``2^18`` samples (5.5 ms) for a lock 6 ms after the start, as at 1K. The
centre-carrier average of ``bol_chest`` (channel estimator specification,
section 3.12) lags such a move by several frames. At the tracking value the
same step moves the line with a time constant of 0.35 s (``CTL_DC_SH`` 10),
and the error that the running mean holds at lock stays as a constant line,
which the centre-carrier correction removes. In ``make test
TEST=p1_level_step_1k`` the two -6 dB steps put 20 of the 63 checked symbols
below 40 dB while the gear still ran after lock, the lowest at 36.57 dB,
with data carriers within five of the centre at 17 to 25 dB. With the gear
set at lock no symbol lies below 40 dB and the lowest is 43.06 dB. ``make
test TEST=adc_dc_lock`` steps a line of 1 % of the amplitude by -6 dB after
lock and requires the estimate to move by no more than the tracking constant
allows plus one LSB. It moved by 1 LSB of a 40.9 LSB step, and by 22 LSB
on the RTL before the change, whose gear stayed at 18. After an enable set
in lock the same level-step error returns until the gear reaches its
tracking value (0.35 s at ``CTL_DC_SH`` 10), so firmware toggles the enable
in lock only after a retune or an ADC change, which leaves the estimate wrong
in any case.

``make test TEST=adc_dc_lock_toggle`` clears and sets the enable in lock with
an offset of 1 % of full scale on both parts (327 output LSBs) and the line
above on I. After 48,000 samples (1 ms) the gear must be at the value of the
law (15), and the residual DC must lie within the decay that the law gives
(a factor of 2.2e-4) plus one LSB of truncation and the ripple of the test
tone at that shift. The residual was 0.50 and 0.00 LSB of 410.5 and -327.0,
against 402.5 and -321.0 on the RTL before the change, whose gear went to 24
at once. With ``CTL_DC_SH`` 2 the gear reached 16 at the end of the law,
67,590 samples after the set enable, and with ``CTL_DC_SH`` 10 it took 24 at
the next rise of lock.

The loop also removes the signal within its noise bandwidth around DC, which
is ``B = 48 MHz * 2^-s / 2`` (two-sided). With OFDM that error lands on the
centre carrier, and its power relative to that carrier is about ``B / df`` for
a carrier spacing ``df`` (elementary rate 64/7 MHz). The residual at the end
of the gear is listed below for the firmware value of 10 and the largest
value of 15. It is computed from the loop constant and was not measured.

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

During the gear the residual is ``B / df`` at the present ``s``, which is
reached ``2^s + 2,048`` samples (``(2^s + 2,048) / 48`` us) after the start, plus one sample for
each step of the gear (``adc_dc_lock_toggle``). P2 and data cells
measured before the first lock after a core reset or a set enable therefore
carry a larger centre-carrier error, and so do all cells within
``2^(CTL_DC_SH + 14)`` samples (0.35 s at the firmware value) if the channel
does not lock. At 32K the centre carrier is wiped out until ``s = 17``
(2.8 ms) and stays within 20 dB of its own power until ``s = 23`` (175 ms)
unless lock comes first. After ``ctl_restart`` the loop is already at its
tracking value and the first P2 is measured as well as any later one.

These residuals hold for a signal with a continuous spectrum at DC. A T2
signal received without a carrier offset also carries a spectral line at DC.
The pilots and P1 repeat every frame, so the mean of the signal over a frame
is not zero. In the ADC samples of t2_mer_noiseless_1k, analysed offline with
the true offset removed, the mean of each frame is 39.4 to 41.0 dB below the
signal RMS, which is about 11 dB below the power of one 1K carrier. A blind
loop cannot separate this line from the ADC offset, so the running mean and
the tracking loop both remove it, and the centre carrier loses its mean value.
The narrow tracking loop only slows this down.

The damaged centre pilot then enters the frequency interpolation of
``bol_chest``, whose Wiener filter spreads it over the carriers within its
span. In t2_mer_noiseless_1k the data carriers 419 to 433 (within seven of the
centre carrier 426) reach 17.2 dB MER, the data carriers 8 to 25 from the
centre about 33 dB (derived from the printed figures), and the carriers beyond
25 about 45.9 dB. The affected span is therefore the centre carrier plus the
Wiener span, and a repair of the centre carrier alone after interpolation
would leave carriers 8 to 25 damaged. The requirement that the centre carriers
equalize like their neighbours is not met by ``bol_adc`` alone at a carrier
offset below a few loop bandwidths. It needs the centre pilot repaired or left
out before the interpolation.

Of the two ways to restore the centre carrier, a narrower loop with a fast
start while the AGC settles and a pilot-aided correction after the transform,
the second is chosen. The signal's own line lies 39 to 41 dB below the signal
RMS and repeats every frame, so a loop of any bandwidth converges to the ADC
offset plus that line. The line is about 11 dB below one 1K carrier and about
4 dB above one 32K carrier, so no loop bandwidth gives a centre carrier
within 40 dB of its neighbours at any size. The correction after the
transform is built in ``bol_chest`` (architecture, section 6.4), and
``bol_adc`` keeps the loop of this section. Because the loop is still gearing
during acquisition, the line it leaves moves from one frame to the next, and
the correction restarts its gear at every acquisition frame (channel
estimator specification, section 3.12). The residual of the loop at the
front-end tap, and the centre carriers as they were before the correction,
are listed below. The Fixed-Point Account (section 3.4) gives the centre
carriers with the correction.

=====  ===================================  =============================  ======================
Size   DC part of the front-end tap         Data MER, centre carriers      Test
       (dB below the signal)                (other carriers)
=====  ===================================  =============================  ======================
1K     40.5                                 18.29 dB (42.08 dB)            t2_mer_noiseless_1k
2K     50.3                                 25.67 dB (33.74 dB)            t2_mer_noiseless_2k
4K     52.0                                 26.84 dB (29.87 dB)            t2_mer_noiseless_4k
8K     47.3                                 16.62 dB (36.40 dB)            t2_mer_noiseless_8k
16K    not run                              not run                        t2_mer_noiseless_16k
32K    not run                              not run                        t2_mer_noiseless_32k
=====  ===================================  =============================  ======================

The centre carriers are the data carriers within seven of the centre carrier.
At 2K and 4K the other carriers are limited by the residual carrier offset and
the image of section 2.3, so their centre figures are not the DC residual
alone.

2.3 IQ correction
-----------------

I is the reference. Q is replaced by ``g * Q - p * I``, with ``g`` and ``p``
in Q2.16. ``g`` integrates ``I^2 - Q^2`` and ``p`` integrates ``2 * I * Q`` of
the corrected samples, each with the constant ``2^-s``, so the corrected parts
have equal power and no correlation. At the AGC target each part carries
``2^-5`` of full-scale power, so the error of the ``g`` loop is ``2^-4`` of its
coefficient error and that of ``I * Q`` is ``2^-5`` of the error of ``p``. The
factor of two gives both loops the time constant ``2^(s + 4)`` samples.

The loop gears down like the DC loop, from ``s = 10`` to the tracking value
``CTL_IQ_SH + 10``, and holds every shift 16 times longer than the DC loop,
``2^(s + 4)`` samples, and the start constant for ``2^16`` samples (four time
constants). It starts, keeps its state and pauses under the same rules as the
DC loop, with ``CTL_IQ_EN`` in place of ``CTL_DC_EN``, and while the enable is
low ``g`` is 1 and ``p`` is 0. The accumulators have 40 fraction bits, so the
steps at the largest shift are not biased by truncation.

A blind estimate is limited by the statistics of the signal that it has
averaged. After ``T`` seconds of a signal of bandwidth ``B`` the image of the
estimate is about ``-10 log10(4 T B)`` dB, so about -52 dB after 5 ms of an
8 MHz channel and -40 dB at the start constant (341 us). The gear reaches
``2^-20`` at the firmware value of 10 after ``2^16`` plus the sum of
``2^(s + 4)`` for ``s`` from 11 to 19 samples, 16.8 million samples or 0.35 s.

A longer average does not remove a bias of the signal itself. The pilots of a
T2 signal are real, and in the project's table set every scattered pilot has
its mirror about the centre carrier in the same symbol, with the same sign
product in every frame, and so have the P2 pilots. The signal is therefore not
circular, and at a zero carrier offset its own ``E[s^2]`` does not average
out. Over the conditioned input of t2_mer_noiseless_2k, with the testbench's
imbalance removed exactly, ``|E[s^2]| / E[|s|^2]`` is 0.023, which puts the
image of a loop that drives ``E[s^2]`` to zero 38.7 dB below the signal. The
front-end tap of that test measured the image of the block at 36.5 dB below
the signal, worse than the 42.8 dB of the testbench's imbalance left
uncorrected. At a carrier offset of more than a few loop bandwidths the bias
turns at twice the offset and averages out.

Of the two ways to meet the image budget of 55 dB at a zero offset, a blind
estimator that is unbiased for a T2 signal and a measurement after the
transform, the second is chosen. Every second-order statistic of the samples
that a blind loop can form, at any lag and in any band, contains the mirror
products of the pilots, and those are the same in every frame, so no blind
estimator on the samples is unbiased for this signal. After the transform
the image of a carrier falls on its mirror about the centre carrier at a
zero offset, and the mirror pairs of data cells are independent, so their
correlation measures the image alone (architecture, section 6.4). The
cells of ``t2_mer_noiseless_2k`` at the estimator tap were analysed offline
with a script that is not part of the project. The mirror pairs of data
cells of the data symbols gave an image 40.5 dB below the signal, against
38.9 dB from the front-end tap of the same run, while the mirror pairs of
pilots gave a correlation of 0.088 of their power, set by their fixed
products. The
measurement is made by ``bol_chest`` and reaches this unit as one report per
data symbol on ``img_*``, already turned to the front-end frame and scaled as
``E[s^2] / E[|s|^2]`` (architecture, section 6.4).

A report is taken when ``img_valid`` is high with ``ctl_lock`` high,
``CTL_IQ_EN`` set, no freeze and no ``ctl_restart`` in the same cycle. A
report taken with ``img_use`` high puts the loop in the image mode, and one
with ``img_use`` low ends it. In the image mode the blind steps are not
applied, the blind gear keeps counting samples, and each taken report adds
``img_re 2^-s_i`` to ``g`` and ``img_im 2^-s_i`` to ``p`` in the cycle after
it, both in the accumulators of 40 fraction bits. The mode ends with
``ctl_lock`` low, ``CTL_IQ_EN`` low or ``ctl_restart``, and ``g`` and ``p``
carry over in both directions. The gear of the image mode is counted in
reports taken with ``img_use`` high. On entry ``s_i`` is
``16 - img_log2`` (at least 3), the entering report counts as the first,
and after ``2^(s_i + 2)`` reports ``s_i`` grows by one after every
``2^(s_i)`` reports until it reaches ``CTL_IQ_SH + 12 - img_log2`` (at least
the start value). A tracking value below the present ``s_i`` sets ``s_i`` to it
at the next report. The time constant of the image mode at the tracking
shift is about one and a half times that of the blind loop at every size
(architecture, section 6.4). Before lock, after a restart and while the
derotator frequency lies outside the gate the loop is blind and at a zero
offset leaves the image given above.

The reports reach the loop up to eight data symbols after the samples they
measure, and ``bol_chest`` turns each by the derotator phase at the end of
its measurement, so a report is turned wrongly by ``4 pi f_d D N (1 + G) /
f_s`` at the derotator frequency ``f_d`` and a delay of ``D`` symbols. The
image mode is stable at every gain used only while that angle stays well
below 90 degrees. The gate of ``bol_chest`` therefore narrows with the
elementary rate (from ``CTL_NOMT``) and by one more bit at 1K, which keeps
the angle at most 23.1 degrees at guard 1/4 at every rate and size
(channel estimator specification, section 3.13, and architecture, section
6.4). ``adc_img_turn`` runs the image mode on turned reports (section 4).

2.4 AGC
-------

The power ``I^2 + Q^2`` of the DC-corrected samples is summed over blocks of
256 ADC samples (5.3 us) while the loop is fast and over blocks of 65,536
samples (1.37 ms) while it tracks. At the end of a block the sum and the
target power ``CTL_AGC_TGT^2`` times the block length pass the same
piecewise-linear log2 (leading one and eight mantissa bits below it,
truncated). The error ``e`` is 48 times the difference of the two logarithms,
a signed value in 1/256 of a word, because one log2 unit of power is 3.01 dB
and one word is 1/16 dB. The update then applies the rules below in order.

1. While tracking, an error of less than two words in magnitude leaves the
   gain unchanged. The dead band is compared with ``e`` before any shift.
2. While tracking, an error above 96 words (two log2 units, about 6 dB hot)
   leaves the gain unchanged and switches the loop to fast blocks for 32
   blocks (170 us), because the ADC is then clipping. ``adc_agc_burst`` is
   high for those 32 blocks, and ``bol_p1`` reports the P1 decisions that
   meet it as failed (bol_p1 P1 Detector and Decoder, section 2.8).
3. While tracking, an error below -96 words (about 6 dB low) is taken for a
   lost signal and leaves the gain unchanged, for at most 64 consecutive long
   blocks (87 ms). A later block in the same run is applied by rule 4, so a
   lasting fade is followed.
4. Otherwise ``e`` is shifted right by ``CTL_AGC_FAST`` (fast blocks) or
   ``CTL_AGC_SLOW`` (long blocks), with its magnitude rounded to nearest and
   halves away from zero, and subtracted from a gain accumulator with eight
   fraction bits. The accumulator is limited to 0 to 1023 + 255/256, and the
   gain word is its integer part.

One block of delay in the loop and a fast shift of 1 (loop gain 0.5) keep the
loop stable with a tuner that settles within a few microseconds. The tracking
time constant is ``2^CTL_AGC_SLOW`` long blocks, 22 ms for a shift of 4. The
fraction bits keep it for every error above the dead band up to a shift of 9.

Every step of the word is a level step inside an OFDM symbol that the time
filter of the channel estimate does not follow, and a step of one word
(0.72 % in amplitude) limits the MER of the symbols around it to about
43 dB. The ADC samples that t2_mer_noiseless_1k writes were analysed offline
with the tuner gain divided out. The power of a 256-sample block has a spread
of 0.70 dB (standard deviation), and a loop on such blocks moved the word by
one or two words every few blocks. A 65,536-sample block has a spread of
0.048 dB (largest deviation 0.08 dB), inside the dead band.

The slope of the piecewise-linear log2 against the true log2 is between 0.69
and 1.39, so the dead band in true dB depends on where the target falls
between two powers of two. For a target whose power over a block is a power of
two (the default 8192) it is -0.091 dB to +0.177 dB. Rule 3 keeps the word
through a dropout, so a signal that returns at its old level finds the gain
unchanged, and rule 2 brings a signal that returns much hotter back within a
few fast blocks instead of 16 long ones.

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

2.6 Control Precedence
----------------------

``ctl_fe_freeze`` is driven by ``bol_ctl`` at lock from the FEF event to the
next good T2 P1 or frame start, so it covers every FEF part. It and the
fields of ``C_AGC`` and ``C_FELOOP`` are registered on entry, so they act one
core cycle after they reach the ports, and ``ctl_restart`` and
``ctl_agc_fast`` act in the cycle they arrive. The outcomes of the control
inputs and register writes, where they meet, are listed below from the
highest precedence.

==========================  ====================================================================
Request                     Outcome
==========================  ====================================================================
core reset                  every loop, count and the FIFO return to their reset state
``ctl_restart``             the gain word returns to 512, the running block and any block in
                            the log pipeline are dropped, and the fast-block and low-block
                            counts of rules 2 and 3 are cleared. This wins over an update, a
                            freeze and a mode change in the same cycle. The DC and IQ loops
                            keep their estimates, and the IQ loop leaves the image mode.
``ctl_fe_freeze`` high      the gain word, the DC and IQ estimates and their gear counters
                            hold, and image reports are not taken. The running block is dropped at the rising edge, no block
                            is summed while freeze is high, a new block starts with the first
                            sample after the falling edge, and a block in the log pipeline is
                            dropped. This wins over ``ctl_agc_fast``.
``ctl_agc_fast`` change     the running block is dropped, so a block whose last sample reaches
                            the sum in the cycle of the change or later is not applied. A block
                            that completed earlier is applied with the shift of its own mode.
                            While high, the AGC uses fast blocks and ``CTL_AGC_FAST``, the DC
                            and IQ gear counters pause, and the counts of rules 2 and 3 stay
                            clear.
``C_AGC`` write             takes effect without dropping the running block. A block is
                            compared with the target written at least four core cycles
                            before its last sample, and a write closer to the end may apply
                            to it or only to the next block. The shift is the one written
                            at least four cycles before the update.
``C_FELOOP`` shift write    a tracking value below the present ``s`` sets ``s`` to it at once,
                            and a value above lets the gear continue to it from the present
                            ``s``
``C_FELOOP`` enable clear   that loop's estimate returns to zero (DC) or to ``g = 1``,
                            ``p = 0`` (IQ) and its gear to ``s = 10``, and both stay there
                            until the enable is set
==========================  ====================================================================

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
                             sums
Image-mode steps             46, 40      truncation  none        equal to the model            adc_img
                             fraction
Drop count, pending events   4, 6        exact       6 bits      exact                         adc_fifo
Half-band coefficients       Q1.15       nearest     none        82.8 dB stopband              adc_hb
Half-band output             16          nearest     yes         83.8 dB SNR against float     adc_hb
AGC log2                     Q6.8        truncation  none        dead band -0.091 to           adc_agc_track
                                                                 +0.177 dB at 8192
AGC gain accumulator         10 + 8      nearest,    0 to 1023   word steps equal to the       adc_agc_track
                                         symmetric               model
AGC block sum                32 + 16     exact       none        exact                         by construction
===========================  ==========  ==========  ==========  ============================  ================

4 Tests
=======

The tests are listed below with the figures of the last run. The tests named
adc_agc_track to adc_gear run ``bol_adc_corr`` and ``bol_adc_agc`` alone with
one sample per core cycle in Verilator, with a tuner model of 96 samples of
delay, so that hundreds of long blocks can be simulated.

==================  ==================================================================  =======================
Test                Checks                                                              Result
==================  ==================================================================  =======================
adc_fifo            counter stream at ADC/core ratios 48/400, 40/400, 62/400 and        pass
                    48/300 MHz, ADC_W 10, 12 and 14, random initial state, Verilator;
                    six ADC and six core resets alone in traffic, output stalls that
                    overflow, and a phase with a 40 MHz core clock (at most two drops
                    per core cycle); every popped sample follows the previous one,
                    the samples lost in gaps equal the ``adc_ev_ovf`` pulses and the
                    status count, the first sample popped after a reset has been
                    taken is newer than the release, presence follows a long ADC
                    reset. Two further phases:
                    four bursts of 15 ADC edges within one cycle of a 2.4 MHz core
                    clock with the output held (15 drops between two core edges,
                    wrap of the Gray count), and ADC resets from just after the ADC
                    edge of the first drop of a stall (before any core edge) to 10
                    core cycles after it, at three core-clock phases, with every
                    drop required in the pulses (48 drops, 48 events)
adc_fifo_rst_edge   ADC resets placed 5, 20 and 40 ps before a core edge and before     pass, no change in a
                    an ADC edge, in a stall with the FIFO full; no FIFO output to the   capture window
                    core side and no drop enable may change within 50 ps before an
                    edge of its clock
adc_fifo_short_rst  a 40 ns ADC reset in a counter stream at 48/400 MHz; presence must  pass, low from the
                    fall at the fourth or fifth core edge after the reset asserts and   fourth core edge
                    be high again 150 ADC cycles after it ends
adc_hb              tone response against the float design, stopband rejection,         deviation 0.0007 dB,
                    error against the float half-band on band-limited noise             82.8 dB, 83.8 dB
adc_loops           tuner model with 2 us delay and 1 us settling, start 15 dB low      pass, see below
                    and 10 dB high, 0.05 gain and 0.05 rad phase imbalance, DC of
                    40 and -25 LSB, 800,000 ADC samples, ``CTL_AGC_SLOW`` of 1
adc_agc_track       420 long blocks at ``CTL_AGC_SLOW`` 4 on a constant-envelope        121 word steps, model
                    tone, level steps of +-0.2, +-0.5, +1 and -3 dB; the word at        121; every segment
                    the end of every segment against a model of section 2.4 written     equal to the model
                    in the test script, the level against the dead band
adc_agc_prec        restart in the cycle of a gain update, ``ctl_agc_fast`` falling     pass
                    in the cycle a fast block completes, freeze at a block end
adc_dropout         noise at the target, a 60 ms dropout, return at 0 dB and +10 dB     0 dB: no clipping,
                    at ``CTL_AGC_SLOW`` 4; word within six words through the            +0.25 dB after six
                    dropout, clipping over within three long blocks, level within       blocks; +10 dB: 6,038
                    1 dB six long blocks after the return. A lasting 10 dB fade is      samples clipped within
                    held for 64 long blocks and then followed to within 1 dB            0.82 ms, +0.38 dB;
                                                                                        fade -0.06 dB after
                                                                                        130 blocks
adc_fef             two FEF parts at -10 and -17 dB and two silent ones, under          no word step in the
                    ``ctl_fe_freeze`` with edges inside blocks; AGC, DC and IQ          40 long blocks after
                    state and gear unchanged through each part                          any FEF part
adc_gear            tone with 0.05 gain and 0.05 rad imbalance and DC of 40 and         ``p`` error -1.9 % at
                    -25 LSB; ``p`` at the end of the ``2^16`` hold, gear at its         the end of the hold;
                    tracking value, estimates and gear kept across ``ctl_restart``      restart moved ``g`` by
                    with 4,000 samples of fast AGC, cleared by the enables              one LSB and nothing else
adc_dc_lock         DC gear at 18 when lock comes during a freeze, held through the     gear 18, then 24; the
                    freeze and set to the tracking value after it; a -6 dB level step   estimate moved 1 LSB
                    of a line of 1 % of the amplitude in lock, with the move of the     of a 40.9 LSB step
                    estimate bounded by the tracking constant
adc_dc_lock_toggle  offset of 1 % of full scale, enable cleared and set in lock; gear   residual 0.50 and 0.00
                    and residual DC 48,000 samples later against the law of section     LSB (bound 1.46 and
                    2.2; with ``CTL_DC_SH`` 2 the tracking value at the end of the      1.44); tracking value
                    law, with ``CTL_DC_SH`` 10 lock lost and back under a freeze, the   at both ends, gear 16
                    gear held at its law value until the freeze falls                   under the freeze
adc_img             ``bol_adc_corr`` and ``bol_adc_iqimg`` on proper noise with 0.012   no mismatch in 2 x 208
                    gain and 0.009 rad imbalance plus a fixed real pattern of period    reports; image -36.5 dB
                    64 at 0.25 of the RMS of a part, which biases ``E[s^2]`` as the     blind, -71.6 dB (8K) and
                    pilots do. The testbench stands in for ``bol_chest`` with           -61.9 dB (1K) in the
                    ``E[s^2] / E[|s|^2]`` of the noise alone after the correction       image mode (target
                    over blocks of 4,096 samples, reported three blocks late: blind     -55 dB)
                    loop, reports out of lock, image mode in lock, reports failing
                    the gate, restart. Two cases, ``log2 N`` 13 with ``CTL_IQ_SH`` 8
                    (gear from 3 to 7) and ``log2 N`` 10 with ``CTL_IQ_SH`` 4 (start
                    shift 6). Mode, gear shift and every step against a model of
                    this section in the test script, the image of the coefficients
                    over the last 20 blocks of the image mode against the budget
adc_img_turn        ``adc_img`` at ``log2 N`` 13 and ``CTL_IQ_SH`` 8 with reports       23.1 degrees: -74.8 dB;
                    five blocks late and turned as a stale derotator phase turns        114 degrees: -10.3 dB
                    them: at 23.1 degrees, the bound of the frequency gate, the image   against -36.5 dB blind
                    mode must meet the budget, and at 114 degrees, the unscaled gate
                    at the 1.7 MHz rate, it must end above the blind image
==================  ==================================================================  =======================

In adc_loops the AGC settles +0.10 and +0.25 dB from the target with 0.06 and
0.12 dB of gain swing while tracking (target 0.5 dB each). The mean DC
estimate is within -86.1 and -84.6 dB of the applied offset. The image
rejection of the mean IQ estimate is 81.3 dB and 78.4 dB against a target of
55 dB, and the instantaneous image rejection at ``CTL_IQ_SH`` of 6 is 76.1 and
73.4 dB. These last figures rose from 69.0 and 68.8 dB when the phase loop was
given the same constant as the gain loop.

In adc_agc_track the level at the end of each segment lies between -0.075 and
+0.138 dB of the target, inside the dead band. In adc_gear the error of ``p``
at the end of the hold is -1.9 % against ``e^-4`` (1.8 %) predicted for four
time constants. With the earlier phase gain it would have been ``e^-2``. The
dropout and FEF tests were also run against the AGC of the previous design,
where the word wound up to 1023 during the dropout and one word step followed
the first FEF part.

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
[63:54]    overflow count since the core reset, saturating at 1023
=========  ==================================================================
