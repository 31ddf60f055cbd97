==================================
bol_p1 P1 Detector and Decoder
==================================

1 Function
==========

``bol_p1`` finds the P1 symbol of one channel in the elementary-rate stream,
measures its coarse timing and fractional frequency offset, requests a 1K
transform of part A from the shared FFT, and decodes the integer offset, S1
and S2 from the returned bins. One instance serves each channel.

The detector follows the C-A-B receiver chain described in the DVB-T2 P1
synchronization thesis (sections 5.3.1.2.3, 5.3.1.4 and 5.3.1.5). Two
frequency-shifted delayed correlators, each averaged over 1,024 samples, are
aligned and multiplied, so the unknown phase of the shift oscillator cancels
and the argument of the product gives the fractional offset. A CW interferer
gives a constant delayed product, which the shift turns into one full turn per
window, so it averages out. An SFN echo splits the correlation peak in two
and puts nulls on the P1 carriers, which the thesis (section 6.4) gives as
the cause of the lower decoding probability on SFN channels. The detection,
the timing, the fractional offset and the S1/S2 decode are each built to use
both parts of a split peak and to pass the nulls (sections 2.2 to 2.6).

The ports are listed below. Every port matches the ``u_p1`` instance of the
top level.

==================  =====  ======  ==================================================
Port                Dir    Width   Description
==================  =====  ======  ==================================================
``clk``, ``rst_n``  in     1       core clock, asynchronous active-low reset
``ch_id``           in     2       channel number, written into ``JT_CH``
``ctl_vec``         in     1024    control vector, ``CTL_P1*`` and ``CTL_CPS`` fields
``ctl_restart``     in     1       discards everything in progress
``ctl_gen``         in     2       channel generation, written into ``JT_GEN``
``ctl_p1_en``       in     1       detection enable, low discards as a restart does
``adc_agc_burst``   in     1       AGC burst mode of ``bol_adc`` (section 2.8)
``tbl_*``           both   \-      table bus, section 4
``smp_*``           both   \-      elementary-rate samples, 12 bits a part
``p1_job_*``        both   \-      P1 transform request with its job tag
``p1_room``         out    1       the bin RAM can take a whole unload
``fo_*``            in     \-      transform unload bus
``p1_det_valid``    out    1       pulse, a P1 has been detected
``p1_det_sidx``     out    32      absolute index of the first sample of part C
``p1_dec_*``        out    \-      decode result, pulse ``p1_dec_valid``
``p1_stat``         out    64      status word, section 6
==================  =====  ======  ==================================================

2 Algorithm and Pipeline
========================

2.1 Correlators
---------------

Every sample ``r[m]`` is written into a 4,096-word sample ring. With the
shift phasor ``w[k] = exp(-j 2 pi k / 1024)`` the two correlators are

* C-A: ``c_ca[m] = r[m-542] w[m-542] conj(r[m])``, summed over 1,024 samples
  and delayed by a further 1,024 samples (``S_CA``),
* A-B: ``c_ab[m] = r[m] w[m] conj(r[m-482])``, summed over 1,024 samples
  (``S_AB``),

and the energy ``E_r`` is the sum of ``|r|^2`` over the last 2,590 samples
(``r[m-2589]`` to ``r[m]``), which are every sample that the two sums use. The
delayed C-A sum is formed directly from the ring (entering product at
``m - 1024``, leaving product at ``m - 2048``), so no sum history is stored.
The combined output is ``P = conj(S_CA) S_AB``. For a P1 starting at ``m0``
both sums are complete for ``m0 + 2107 <= m <= m0 + 2589``, and the argument
of ``P`` there is ``2 pi`` times the offset in P1 spacings.

Each running sum adds the rotated new product and subtracts the rotated
leaving product. Both are quantized by the same truncation of the same ring
samples, and the phasor of index ``k`` equals that of ``k - 1024``, so the
sums are exact and never drift. Ring words read before the ring has been
filled since the last reset or clear are taken as zero, so the sums cover only
samples written since then.

A sample takes a fixed sequence of 22 core cycles on one complex multiplier
(three stages): six ring reads and one write, four delayed products, two
energies, two rotations, normalization and the combined product. ``smp_ready``
is low only during the sequence, so every sample arriving at 12 MS/s or less
(33 core cycles or more apart) is taken at once.

2.2 Metric and detection
------------------------

The sums are scaled by the exponent that brings ``E_r`` to 16 bits, and
``P`` goes through a 16-step serial vectoring CORDIC for its magnitude and
angle. The normalized metric

``mu = 16 |S_CA| |S_AB| / E^2``, with ``E = (2048 / 2590) E_r``,

is close to 1 for a noiseless P1 at signal level and near 0 for noise. The
scale of ``E`` is folded into the divisor constant, so on a signal of
constant power ``E`` equals the energy of 2,048 samples. Because ``E_r``
holds every sample of both sums, a loud stretch that is still in ``S_CA``
is also in ``E``, and a quiet stretch after it does not raise ``mu``. The
metric is formed in U1.15 by a 16-step restoring divider and saturates at
65,535.

A detection starts on either of two conditions, provided 4,095 samples have
been written since the last clear and 256 groups (1,024 samples) of metric
history have been written since the last reset, clear or detection:

* ``mu >= CTL_P1THR``,
* the area condition below.

The area condition catches a P1 whose peak an echo has split into two parts
that each stay below the threshold. It is formed from the group maxima of the
metric history (section 2.3). The area sum is the sum of the last 256
complete groups, and the guard count is the number of those groups at or
above the guard level ``CTL_P1THR / 2 + CTL_P1THR / 4`` (each term truncated).
The condition holds at a sample when the area sum is at least
``72 CTL_P1THR`` (a mean group maximum of 9/32 of the threshold) and the
guard count is not zero. The group of the sample itself is not included.

The area sum, the guard count and the group fill count are cleared at reset,
at every clear (section 2.7) and when a detection is reported. Each written
group is added, and once 256 groups have been written since the clearing the
group written 256 groups earlier is subtracted in the same cycle. That group
is read from the history RAM at the third sample of the group, one sample
before the new group is written, so no RAM word written before the clearing
is ever used. The sums run through the collection, where they are not used,
and stop during the history scan, when no group is written.

The guard removes false alarms of the area sum on noise, where the metric of
a whole window can rise with no group near the threshold. On noise at the
signal level the float model with the rules of the unit gives 4 detections
in 99.8 million samples with the guard off and none with it
(``make test TEST=p1_noise_model``). The false-alarm rate is therefore below
3e-8 a sample (95 % bound for zero events), 0.27 a second at 9.14 MS/s.

2.3 Timing and split peak
-------------------------

The metric history is kept as the maximum of each group of four samples in a
1,024-entry RAM, with the angle of ``P`` at that maximum rounded to 8 bits
(the first maximum of a tie). Groups start at the first metric after a clear
or a report.
After a trigger the unit records 3,072 more samples and their maximum metric
with its angle (the peak), so the history holds 1,024 samples ahead of the
trigger. The collection ends
with the group that holds the last of these samples. The unit then reads the
whole
history once (1,024 cycles, from the oldest entry at the write pointer in
write order) and finds the first and last groups of the region. A group
belongs to the region when it meets either of two conditions:

* its maximum is at or above the region limit ``CTL_P1FRAC / 256`` of the
  peak,
* its maximum is at or above 7/8 of the region limit (each truncated) and its
  angle lies within 16/256 of a turn of the angle of the peak, both ends
  included.

The second condition widens the region over the weaker part of a split peak
(see below). The centre of the region, less 2,338, is ``p1_det_sidx``. The
constant is the region centre for a fraction of one half measured on
noiseless P1 symbols of the project table set, where the wide condition moves
the centre by less than one sample in the float model. History written
before the scan is not reused, so the next trigger waits for 256 new groups.

The metric index of the first sample of the first group, less 1,928, is the
start of part C for the decoder, which takes part A 542 samples after it. The
constant is the region start, 410 samples ahead of the centre with no echo.
It is the earlier constant of 1,950, measured with the region limit alone,
moved by the 22 samples by which the wide condition moves the region start of
noiseless P1 symbols in the float model. With a 0 dB echo of delay ``D`` the
region start marks the first path, and part A taken there holds all of that
path and the last ``1024 - D`` samples of the later one, so the carriers vary
between one half and three halves of the first path and are never nulled. A
window at the centre lies ``D / 2`` late and cuts both paths equally. The
frame timing reported in ``p1_det_sidx`` and ``p1_dec_sidx`` stays on the
centre.

The history RAM has one port. Group writes and leaving-group reads happen
only while the unit searches or collects, and the scan only after the
collection, so the two never meet (``p1_peak_chk``). Samples that arrive
during the scan are not written into the history.

A trigger caused by a P1 comes no later than 2,589 samples (threshold) or
3,075 samples (area) after the start of its last path, the ends of the
complete sums and of the metric of that path. The detection is reported 31
samples after the collection at the shortest sample spacing, so at most
``D + 5,692`` (threshold) or ``D + 6,178`` (area) samples after the P1 start
for a last path ``D`` samples after the first. The guard-interval unit
budgets its P1 gate on these figures.

An echo of delay ``D`` reaches both correlators turned by
``exp(-j 2 pi D / 1024)`` against the main path, because the shift phasor has
advanced by ``D`` samples. Where the two trapezoids overlap they cancel in
part, and the peak splits into a part before the overlap, from the main path
alone, and a part after it, from the echo alone. At ``D = 512`` the turn is
``pi`` and the parts lie about 1,000 samples apart. When both parts reach
``CTL_P1FRAC / 256`` of the maximum the centre lies between the paths. With
the limit alone a weaker part below it would be left out, and the centre
would lie on the other part, about 250 samples outside the span of the two
paths at ``D = 512``. The weaker part carries the angle of ``P`` of the
stronger part (see the fractional offset below), so the wide condition takes
it in down to 7/8 of the limit. A CW on a P1 carrier raises a shoulder of
about a third of the peak some 1,000 samples ahead of it. With
``CTL_P1FRAC`` at one half, 7/8 of the limit is 0.4375 of the peak, so the
shoulder is kept out by its level alone, as it is for any limit above about
0.38 of the peak. The angle test acts only on a group between 7/8 of the
limit and the limit (0.4375 to 0.5 of the peak at one half), and keeps out
such a group whose angle is not that of the peak. A plain limit of 3/8 of
the peak, with no angle test, took in the shoulder and lost 7 and 4 frames
of 100 in ``p1_cw_used`` and ``p1_cw_unused`` in the float model.

The fractional offset is the angle of the phasor sum

``F = sum of mu[m] exp(j arg P[m])``

over the trigger sample and the collected samples, each taken when its ``mu``
is at or above half of ``CTL_P1THR``, in Q1.15 P1 spacings (``2 pi`` of angle is one spacing),
positive when the received signal lies higher in frequency. It lies in
``[-0.5, 0.5)``. In ``P`` the turn of the echo appears once conjugated and once
not, so both parts of a split peak carry the same angle and both add to
``F``. The angle of the peak sample alone is biased where the parts overlap.
This holds for every echo delay except near 1,024 samples, where the
cross-path term of the C-A product is a copy of the A-B product turned by the
echo phase, so ``F`` depends on that phase (section 9). The unit phasor is
read from the 10-bit sine table with the angle rounded. The table and the two
products of ``mu`` with the phasor have their own logic in the peak stage, so
they take no slot of the correlator sequence. A second serial CORDIC takes
the angle of ``F`` at the start of the history scan.

Samples ahead of the trigger are not in ``F``. An area trigger that comes
after the peak has passed finds no collected sample at or above half the
threshold, so ``F`` is empty and its angle carries no offset. A detection
whose collection holds no such sample (its peak below half of
``CTL_P1THR``) is therefore dropped at the end of the scan. Nothing is
reported, no job is requested, and the search starts again with new history
as after a report. That P1 is lost, and the next one follows a frame later.
This happens in two cases:

* An area trigger late in a split peak. Float-model runs with a 0 dB echo at
  512 samples and -1 dB SNR gave area triggers up to ``m0 + 3,100``.
* A P1 that starts less than about 1,100 samples after a clear (1,200 at
  0 dB SNR in the float model). The history and the area sum fill from the
  first metric after the clear, but no trigger is allowed before 4,095
  samples, so the peak of such a P1 lies in the history and only its tail
  follows.

Two ways to keep the fraction of a late area trigger were tried in the float
model and not taken. Collecting 2,048 samples after an area trigger lost P1s
with a CW on an unused carrier, where the area condition holds well ahead of
the peak, and adding the samples ahead of the trigger to ``F`` gave no more
frames at 0 dB SNR.

2.4 Job and bin capture
-----------------------

A detection requests a P1 job with the tag fields below. Every other field is
zero.

=============  ===============================================
Field          Value
=============  ===============================================
``JT_CH``      ``ch_id``
``JT_KIND``    ``KIND_P1``
``JT_LOG2``    10
``JT_STYPE``   ``STYPE_P1``
``JT_WSTART``  region start less 1,928, plus 542, first sample of part A
``JT_FRAC``    measured fractional offset
``JT_BUDGET``  ``2048 * CTL_CPS``, Q8.8 fraction dropped
``JT_GEN``     ``ctl_gen``
``JT_BIN0``    512
``JT_NOUT``    1024
``JT_K0``      -512
=============  ===============================================

Bins are captured from beats whose tag has this channel, ``KIND_P1``, the
current generation and the requested ``JT_WSTART``, into a 1,024-word RAM at
address ``fo_k + 512``. The bin powers are summed during the capture. An
unload that ends with fewer than 1,024 beats is discarded. ``p1_room`` is high
while no capture or decode is in progress.

A detection while a request waits for acceptance, or while bins are captured
or decoded, is reported on ``p1_det_valid`` but gets no job. It is counted in
the status word. A detection after the job was accepted but before its bins
arrive replaces the job, and the older bins are then ignored by their
``JT_WSTART``.

2.5 Integer offset
------------------

At the start of the decode the carrier map is walked once (853 cycles) into a
list of the 384 map carriers. Each candidate offset ``o`` from -65 to 65 is
one pipelined pass over the list that accumulates
``min(|X[c - 426 + o]|^2, L)``, with the limit ``L = CTL_P1LIM / 16`` times
the mean bin power. The first largest sum gives ``p1_dec_int``.

The offset range is plus or minus 64 spacings of integer part with any
fraction, a total offset up to 64.5 in magnitude. The search reaches one
spacing further on each side, because a measured fraction beyond one half
wraps to about minus one half and leaves a residual of 65 after the
derotation. ``p1_dec_int + p1_dec_frac`` then still gives the total offset.
The two extra passes cost 784 cycles.

2.6 S1 and S2
-------------

At the integer offset the differential product
``z_i = X_i conj(X_(i-1))`` of consecutive map carriers is limited to ``L`` in
each part, descrambled with the sign of scrambling bit ``i`` and correlated
with bit ``i`` of every pattern. The products are summed separately for
carrier gaps ``c_i - c_(i-1)`` of 1, 2, 3, 4, 5 and 6 or more. Summing by gap
keeps the phase ramp of a timing error or of an echo, which is the same for
every pair with the same gap, from cancelling the correlation.

In the same pass the second-order product ``X_i conj(X_(i-2))`` is limited in
the same way, descrambled with the signs of scrambling bits ``i`` and
``i - 1``, correlated with the product of pattern bits ``i`` and ``i - 1`` and
summed separately for gaps ``c_i - c_(i-2)`` of 2 to 7 and 8 or more. An echo
of delay ``D`` and gain ``g`` multiplies bin ``k`` by
``1 + g exp(-j 2 pi k D / 1024)``. At ``D = 512`` and an echo phase near 0 or
``pi`` every other bin is nulled, and a first-order product that touches a
nulled carrier carries no information. The second-order product of the two
neighbours of that carrier still carries the pattern.

A product is used only where every pattern bit it carries belongs to the
field being decoded. The items that take each product are listed below. The
list is walked in three stretches (items 0 to 63 and 319 to 383 for S1, 63 to
319 for S2), and the first item of a stretch is read only as the phase
reference. The two S1 stretches add to one set of sums.

=======  ========================  ========================
Field    First-order items ``i``   Second-order items ``i``
=======  ========================  ========================
S1       1 to 63, 320 to 383       2 to 63, 321 to 383
S2       64 to 319                 65 to 319
=======  ========================  ========================

Each gap sum is held in 26 bits. Before squaring it is shifted right by 8
(arithmetic, toward minus infinity) and saturated to plus or minus 32,767.
The pattern metric is the sum of the squared magnitudes of the 13 reduced
sums, unsigned in 35 bits.

The largest metric gives S1 (8 patterns) and S2 (16 patterns).
``p1_dec_ok`` is high when, for both fields, the margin between the best and
second-best metric is at least ``CTL_P1Q / 2^15`` of the best, and the map
holds exactly 384 carriers. ``p1_dec_fef`` is high for S1 = 010.
``p1_dec_frac`` and ``p1_dec_sidx`` repeat the detection.

The decode takes 57,999 core cycles from the last bin (``p1_awgn``), most of
them in the 131 integer passes of about 393 cycles.

2.7 Clear
---------

``ctl_restart`` or a low ``ctl_p1_en`` clears the correlator sums, the ring
fill count, the area sum with its guard and fill counts and the phasor sum,
stops the detection and decode state machines and drops a job request that
has not been accepted. Samples are still taken, and the ring fills again from
the next sample. A reset clears the same state.

2.8 Decisions during ADC clipping
---------------------------------

When a signal returns hotter than the gain the AGC holds, the ADC clips until
the AGC has stepped down. The coarse timing of a P1 detected then has been
seen hundreds of samples late (``loss_return_1k``), and its offsets and
signalling are not trusted either. ``bol_adc`` raises ``adc_agc_burst``
while its AGC is in burst mode, the fast blocks that follow a long block
more than 6 dB hot (bol_adc ADC Front End, section 2.4). ``bol_p1`` keeps the
index of the last sample taken while the flag was high, and a decision is
reported with ``p1_dec_ok`` low when the flag is high in its cycle or that
sample lies at or after the P1 start ``p1_dec_sidx``. The sample is forgotten
16,384 samples after it was taken, longer than any decision takes, so the
modulo compare of the indices never wraps. A P1 whose samples or
decision met the burst mode is therefore a failed decode for every user, in
``bol_ctl`` (``EV_P1_BAD``, no state change), in the frame timing of
``bol_gi`` and in the status word. A restart forgets the sample.

Burst mode begins only at the end of the long block that was hot, up to
65,536 ADC samples (1.37 ms) after the clipping began. A P1 decided within
that block is not caught by this rule. The acquisition takes its frame
timing from every later decoded P1 (bol_gi, section 4.2), which corrects it.

3 Control Fields
================

The control fields read by the unit are listed below.

================  ========  ===================================================
Field             Format    Use
================  ========  ===================================================
``CTL_P1THR``     U1.15     detection threshold on ``mu``
``CTL_P1FRAC``    U0.8      fraction of the maximum that bounds the peak region
``CTL_P1LIM``     U4.4      bin power limit, in units of the mean bin power
``CTL_P1Q``       U1.15     required relative margin of the S1 and S2 metrics
``CTL_CPS``       Q8.8      core cycles a sample, for ``JT_BUDGET``
================  ========  ===================================================

4 Tables
========

The unit owns the three tables below. Every table is held in bit order, bit
``b`` of word ``w`` being element ``32w + b``, and element 0 is the first in
time or carrier order. Writes take effect at once and must be made while the
channel is stopped. A read returns the word in the acknowledge cycle.

==================  ======  ===================================================
Table               Words   Contents
==================  ======  ===================================================
``TBL_P1_MAP``      32      bitmap of P1 carrier indices 0 to 852, carrier
                            ``c`` at bin ``c - 426`` from DC
``TBL_S12``         144     S1 pattern ``s`` in words ``2s`` and ``2s + 1``,
                            S2 pattern ``s`` in words ``16 + 8s`` to ``23 + 8s``
``TBL_P1_SCR``      12      scrambling bits of list items 0 to 383
==================  ======  ===================================================

The transmitted bit of item ``i`` is the pattern bit exclusive-or the
scrambling bit, and the items are DBPSK modulated in carrier order from a
reference of +1 before item 0. The map and scrambling words are held in flops,
the patterns in a RAM.

5 Memories
==========

The RAMs of one instance are listed below.

=========================  ============  ==========  ======================
RAM                        Words x bits  Bits        Implementation
=========================  ============  ==========  ======================
Sample ring                4096 x 24     98,304      two 2048x39 macros
Metric history             1024 x 24     24,576      one 2048x39 macro
Bins                       1024 x 32     32,768      one 2048x39 macro
S1 and S2 patterns         144 x 32      4,608       one 256x32 macro
Carrier list               384 x 10      3,840       flops
Map and scrambling words   44 x 32       1,408       flops
=========================  ============  ==========  ======================

6 Status Word
=============

The fields of ``p1_stat`` are listed below. Counts wrap.

=========  ==================================================================
Bits       Field
=========  ==================================================================
[2:0]      S1 of the last decode
[6:3]      S2 of the last decode
[7]        ``p1_dec_ok`` of the last decode
[15:8]     integer offset of the last decode, signed P1 spacings
[31:16]    fractional offset of the last decode, signed Q1.15
[47:32]    peak ``mu`` of the last detection, U1.15
[55:48]    detections
[63:56]    failed decodes, either not ok or given no job
=========  ==================================================================

7 Fixed Point
=============

Every quantization point is listed below. The detector figures compare the
unit with the floating-point receiver's P1 functions (``p1_detect`` and
``p1_decode`` of the reference model, which run the algorithm of section 2)
on the same 12-bit stream in test ``p1_awgn`` (100 frames, AWGN 0 dB).

==============================  =====================  ==================  ==================  ==============================
Point                           Width                  Rounding            Saturation          Contribution against float
==============================  =====================  ==================  ==================  ==============================
Delayed product                 25 bits to 17          truncation          none needed         joint with the rows below
Shift phasor                    Q1.15, 16 bits         nearest             none                joint with the rows below
Running sums ``S``              44 bits                exact               none needed         joint with the rows below
Energy ``E_r``                  36 bits                exact               none needed         joint with the rows below
Normalized sums                 18 bits                truncation          yes                 joint with the rows below
Combined product to CORDIC      27 bits                truncation          none needed         joint with the rows below
CORDIC angle and magnitude      16 steps, 30 bits      truncation          none                joint with the rows below
Unit phasor of the angle        10-bit angle, Q1.15    nearest             none                joint with the rows below
Phasor sum ``F``                44 bits                exact               none needed         joint with the rows below
Sum to the second CORDIC        27 bits                truncation          none needed         frac rms 0.0198 against 0.0199
Metric ``mu``                   U1.15                  truncation          65,535              timing rms 20.0 against 20.0
Metric history                  16 bits, group of 4    maximum             none                included in the timing row
Angle at the group maximum      8 bits                 nearest             wraps               included in the timing row
Area sum                        24 bits                exact               none needed         included in the timing row
Area guard count                9 bits                 exact               none needed         included in the timing row
Bin limit and scale             17 bits signed         truncation          at ``L``            joint with the rows below
Gap sums, both orders           26 bits                exact               none needed         joint with the rows below
Gap sums before squaring        16 bits, shift 8       truncation          yes                 found counts, section 8
Pattern metric                  35 bits                exact               none needed         found counts, section 8
==============================  =====================  ==================  ==================  ==============================

The frac and timing figures are ``total offset error rms`` and ``timing error
rms`` of ``p1_awgn`` against its ``float model`` line (``make test
TEST=p1_awgn``). The model forms the area condition and the region as the
unit does, from group maxima, and keeps the metric per sample for ``F``. Its
energy spans the same 2,590 samples as ``E_r`` with the same scale, and it
drops a detection with an empty ``F`` (section 2.3). The decode path has no
separate figure. Its effect shows in the found counts of the unit and the
model in section 8, which also include the transform of the testbench.

8 Tests
=======

The testbench ``tb_p1`` feeds the NumPy stimulus at one sample every 33
cycles, loads and reads back the tables, and answers P1 jobs with a
behavioural transform. The transform takes the 1,024 samples of part A from
the testbench copy of the stream, removes ``JT_FRAC`` with a rotator,
computes a floating-point DFT and unloads 16-bit block-floating-point bins.
Every job is accepted after a random delay and unloaded after a random delay,
behind an unload with another generation and one for another channel. The
bound checker ``p1_chk`` asserts that no sample is refused, that a job
request holds until accepted, the fixed tag fields, the one-cycle pulses, the
table bus rules and that no result appears while the unit is disabled.
``p1_dec_chk`` and ``p1_peak_chk`` assert that no RAM is written and read by
two users in one cycle, that room is low through capture and decode, and that
the metric divider is free for every sample. ``p1_peak_chk`` also keeps a
shadow of the groups written since the last clear and asserts that the area
sum, the guard count and the fill count equal their values from it, and that
the history scan reads the last 1,024 groups oldest first, each written since
reset.

The stimulus is built from the project table set with random S1 and S2, an
integer offset across -64 to 64 (the first two frames at 64 and -64) and a
fraction of 0.42 to 0.48 of either sign, or a fixed total offset where the
table gives one. Noise and CW power are set against
the P1 power. An echo has the gain of the main path and a new random phase in
every frame, and the two paths together are scaled to the P1 power. A frame
is found when a detection lies within 128 samples of the P1, or between the
two paths of an echo widened by 128 samples, and the decode is ok with the
sent S1 and S2 and with ``int + frac`` within 0.1 spacings of the applied
offset. The test settings are ``CTL_P1THR`` 0.05, ``CTL_P1FRAC`` 1/2,
``CTL_P1LIM`` 4 and ``CTL_P1Q`` 0.1.

Every test except ``p1_ctl``, ``p1_tie``, ``p1_early``, ``p1_dropout`` and
the noise tests also runs the float model's ``p1_detect`` and ``p1_decode``
on the same 12-bit stream with the same settings and scores them by the same
rules. The two counts are printed side by side, so a miss can be put down
to the algorithm or to the unit.

The tests and their last measured results are listed below. Every figure was
measured by ``make test TEST='p1_*'``. The sweeps run 25 frames on each of
seeds 11 to 14 and apply the target to the 100 frames together.

======================  ============================================================  ==============  ==============  ==========
Test                    Condition                                                     Found           Float model     Target
======================  ============================================================  ==============  ==============  ==========
``p1_awgn``             AWGN 0 dB                                                     100 of 100      100 of 100      99
``p1_cw_dc``            CW at DC at signal power, AWGN 0 dB                           100 of 100      100 of 100      99
``p1_cw_used``          CW on a map carrier at signal power, AWGN 0 dB                99 of 100       100 of 100      99
``p1_cw_unused``        CW on an unused carrier at signal power, AWGN 0 dB            100 of 100      100 of 100      99
``p1_sfn_300``          0 dB echo at 300 samples, AWGN 0 dB                           98 of 100       98 of 100       95
``p1_sfn_512``          0 dB echo at 512 samples, AWGN 0 dB                           98 of 100       98 of 100       95
``p1_sfn_300_sweep``    as ``p1_sfn_300``, four seeds                                 100 of 100      100 of 100      95
``p1_sfn_512_sweep``    as ``p1_sfn_512``, four seeds                                 98 of 100       98 of 100       95
``p1_ctl``              restart, disable and reset in traffic, random initial state   8 of 8          not run         8
``p1_ctl_verilator``    the same in the Verilator build                               8 of 8          not run         8
``p1_noise``            noise at the signal level in place of every P1, 150 frames    0 detections    not run         0
``p1_tie``              ``CTL_P1LIM`` 0, so every integer candidate sums to zero      10 of 10        not run         10
``p1_edge_pos``         AWGN 0 dB, total offset +64.48 in every frame                 100 of 100      100 of 100      99
``p1_edge_neg``         AWGN 0 dB, total offset -64.48 in every frame                 100 of 100      100 of 100      99
``p1_sfn_1024``         0 dB echo at 1,024 samples, AWGN 0 dB                         81 of 100       81 of 100       95
``p1_reset_noise``      noise, random initial state, reset, restart and disable       0 detections    not run         0
``p1_noise_model``      float model only, noise, 25 streams of 4 million samples      not run         0 detections    0
``p1_agc_burst``        AWGN 0 dB, 10 frames, burst mode over half of frame 4's P1    9 of 9          9 of 9          8
``p1_early``            AWGN 30 dB, a restart 253 to 649 samples ahead of 20 P1s      0 wrong ok      not run         0 wrong ok
``p1_dropout``          AWGN 40 dB, every other P1 of 40 silent                       0 detections,   0 detections    0 detections,
                                                                                      20 of 20                        20
======================  ============================================================  ==============  ==============  ==========

``p1_noise`` runs a stream of 150 frames (872,666 samples) with filler
in place of every P1 and passes when no detection is reported. The
requirements give no false-alarm figure, and a detection on noise costs a
transform and a failed decode, so the noise tests require none.
``p1_noise_long`` (full suite) runs 2,000 frames (11.6 million samples) in
the same way. The stimulus of a noise test is built and written 200 frames at
a time, and the testbench reads it as it sends it, into a ring of 2^20
samples from which the transform of a job takes part A, so the run needs no
more memory than a short one. With no P1 to decode, the testbench of a noise
test does not wait for a decode after each frame. The run gave no detection
in 11.6 million samples, in 9 minutes and at most 313 MB in one process
(``make test SUITE=full TEST=p1_noise_long``). At a rate
near 3e-8 a sample a simulation cannot show the rate itself, so
``p1_noise_model`` counts the detections of the float model, with the unit's
rules, over 99.8 million samples and also reports the count with the area
guard off. ``p1_reset_noise`` starts from a random initial state of every
flop and RAM of the unit, so the history RAM holds non-zero words at the
first reset, and then feeds noise through a reset in frame 4, a restart in
frame 9 and a disable in frame 14. It passes when no detection is reported
and the area checks of ``p1_peak_chk`` hold. The CW targets are the AWGN
target, because the requirements give none of their own for CW.

The echo tests at 300 and 512 samples meet their target, and
``p1_sfn_1024`` misses it and is a known issue. The float model gives the
same counts within one frame, so the limit is the algorithm and not the fixed
point. Before the wide region and the area limit of 72 thresholds the 512
sweep gave 93 of 100. Of its seven losses, three were split peaks whose
weaker part stayed below the region limit, so the centre lay outside the
span of the paths, and three were split peaks that met neither the threshold
nor the area limit of 80 thresholds, with areas of 76 to 79. In the float
model the wide region alone recovers the first kind, and the area limit
alone the second. The losses that remain are listed below.

=====================  ==========================================================
Test                   Frames lost
=====================  ==========================================================
``p1_sfn_300``         2, ``int + frac`` 0.10 and 0.12 spacings from the offset
``p1_sfn_512``         2, a weaker part at 0.29 of the peak, and a peak of 0.04
                       that meets neither trigger
``p1_sfn_512_sweep``   2, a decode below the ``CTL_P1Q`` margin, and an area
                       trigger after the peak, dropped with an empty ``F``
``p1_sfn_1024``        19, 11 offset errors, 6 decodes below the margin, 2 wrong
                       S1 or S2
=====================  ==========================================================

A float-model probe, not a registered test, ran a 0 dB echo at 100, 200,
400, 600, 700, 800 and 900 samples (50 frames each, AWGN 0 dB, random echo
phase). It found 345 of 350 frames, and 341 with the region limit alone and
the area limit of 80. No delay lost more than 2 frames of 50.

``p1_tie`` checks that a tie in the integer search goes to the first
candidate, -65, as section 2.5 requires. Every decode must report
``p1_dec_int`` -65 and ``p1_dec_ok`` low. ``p1_edge_pos`` and
``p1_edge_neg`` hold the fraction near one half at the edge of the range,
where a search over -64 to 64 fails whenever the fraction wraps.

In ``p1_agc_burst`` the burst flag is high over the second half of the P1 of
frame 4, which must give no decode with ``p1_dec_ok`` high and is left out
of the count, while the other nine frames are found as in ``p1_awgn``. On
the RTL before the rule of section 2.8 frame 4 decoded with ``p1_dec_ok``
high and the test failed.

In ``p1_early`` every other P1 of 40 frames follows a restart, by a lead
drawn from 200 to 767 samples and never before the frame begins (253 to 649
with seed 21), at 30 dB SNR. Each of these P1s leaves ``F`` empty (section
2.3). The test passes when no decode reported ok carries an S1, an S2 or a
total offset, within 0.1 spacings, other than those of the nearest P1. A
detection after a restart runs into the next frame, and the next restart can
cut the detection of that frame in turn, so the frames found (17 of 40) have
no target.

In ``p1_dropout`` the P1 of every other frame of 40 is silent, so only the
channel noise, 40 dB below the signal, is received for its 2,048 samples.
The test passes when none of these frames gives a detection and the 20
frames with a P1 meet the AWGN target.

In ``p1_ctl`` frame 3 is cut by a restart, frame 6 by a low ``ctl_p1_en`` and
frame 7 follows it before the ring has refilled, and these three must give no
decode. Frame 9 holds a core reset with a sample and a table write in the
first cycle after it and is left out of the count.

9 Limitations
=============

* The timing error of the centre rule is about 20 samples rms at 0 dB SNR
  (``p1_awgn``), the same as the floating-point detector. For an echo the
  centre lies between the paths when both parts of the split peak join the
  region, and otherwise on the stronger part.
* An echo later than about 1,900 samples falls outside the 3,072 samples
  recorded after a threshold trigger.
* At 0 dB SNR a 0 dB echo at 512 samples gives 98 and 98 frames of 100
  (``p1_sfn_512``, ``p1_sfn_512_sweep``). A weaker part below 7/8 of the
  region limit is still left out, and the centre then lies on the stronger
  part.
* A 0 dB echo at 1,024 samples (the guard of 8K 1/8 and 4K 1/4) gives 81
  frames of 100 (``p1_sfn_1024``), short of the 95 required, and the float
  model 81. The C-A product carries a copy of the A-B product turned by the
  echo phase, so ``F`` depends on that phase, and 11 of the 19 lost frames
  are offset errors. The losses gather near an echo phase of one half turn,
  where 17 of the 19 frames that the float model loses lie (0.42 to 0.74
  turns). The mechanism was not analysed further, and no fix inside the
  detector is known.
* The wide region relies on the angle of ``P`` at the peak. A CW whose
  shoulder happens to carry that angle within 1/16 turn and reaches 7/8 of
  the region limit widens the region. ``p1_cw_unused`` loses no frame, and
  ``p1_cw_used`` loses one, detected 449 samples ahead of its P1. A
  float-model probe with a CW at signal power on five map carriers and three
  unused carriers (40 frames each, AWGN 0 dB) found 317 of 320 frames,
  against 318 with the region limit alone. These runs are no
  evidence for the angle test, because at ``CTL_P1FRAC`` one half a
  shoulder of about a third of the peak lies below 7/8 of the limit and is
  kept out by level. No run places a shoulder between 0.4375 and 0.5 of the
  peak, where the angle test decides. A sweep of the CW frequency with a
  shoulder above 0.44 of the peak was not run.
* ``F`` holds only the trigger sample and the samples after it. A detection
  whose ``F`` is empty is dropped (section 2.3), which loses a P1 that starts
  less than about 1,100 samples after a clear (``p1_early``) and a split
  peak whose area trigger comes late. Float-model runs with a 0 dB echo at
  512 samples gave such triggers at 0 dB SNR and more often at -1 dB SNR,
  and ``p1_sfn_512_sweep`` loses one frame this way.
* With a CW on an unused carrier at signal power the area condition can hold
  about 2,000 samples ahead of the P1 peak, so the region there depends on
  the full 3,072 samples collected after the trigger. Collecting fewer after
  an area trigger lost P1s in ``p1_cw_unused``.
* A detection within 1,024 samples after the end of a history scan is not
  possible, and a second detection while a decode runs gets no job.
* The timing assumes consecutive ``smp_sidx`` values over the 4,096 samples
  of the metric history, as the resampler delivers them.
