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
window, so it averages out.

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

and the energy ``E`` is the sum of ``|r|^2`` over the last 2,048 samples. The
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

The sums are scaled by the exponent that brings ``E`` to 16 bits, and ``P``
goes through a 16-step serial vectoring CORDIC for its magnitude and angle.
The normalized metric

``mu = 16 |S_CA| |S_AB| / E^2``

is close to 1 for a noiseless P1 at signal level and near 0 for noise. It is
formed in U1.15 by a 16-step restoring divider and saturates at 65,535. A
detection starts when ``mu >= CTL_P1THR``, provided 4,095 samples have been
written since the last clear and 1,024 samples of metric history precede the
sample.

2.3 Timing and split peak
-------------------------

The metric history is kept as the maximum of each group of four samples in a
1,024-entry RAM. After a trigger the unit records 3,072 more samples and the
maximum metric with the angle of ``P`` at that maximum. It then reads the
whole history once (1,024 cycles) and finds the first and last groups at or
above ``CTL_P1FRAC / 256`` of the maximum. The centre of that region, less
2,338, is ``p1_det_sidx``. The constant is the region centre for a
fraction of one half measured on noiseless P1 symbols of the project table
set. The split peak of an SFN echo therefore gives the middle between the
paths. History written before the scan is not reused, so the next trigger
waits for 256 new groups.

The fractional offset is the angle of ``P`` at the maximum, in Q1.15 P1
spacings (``2 pi`` of angle is one spacing), positive when the received
signal lies higher in frequency. It lies in ``[-0.5, 0.5)``.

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
``JT_WSTART``  ``p1_det_sidx + 542``, first sample of part A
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
list of the 384 map carriers. Each candidate offset ``o`` from -64 to 64 is
one pipelined pass over the list that accumulates
``min(|X[c - 426 + o]|^2, L)``, with the limit ``L = CTL_P1LIM / 16`` times
the mean bin power. The first largest sum gives ``p1_dec_int``.

2.6 S1 and S2
-------------

At the integer offset the differential product
``z_i = X_i conj(X_(i-1))`` of consecutive map carriers is limited to ``L`` in
each part, descrambled with the sign of scrambling bit ``i`` and correlated
with every pattern (S1 over list items 1 to 63 and 320 to 383, S2 over items
64 to 319). The products are summed separately for carrier gaps of 1, 2, 3, 4
and 5 or more, and the pattern metric is the sum of the squared magnitudes of
the five sums. Summing by gap keeps the phase ramp of a timing error or of an
echo, which is the same for every pair with the same gap, from cancelling the
correlation. The first item of each stretch is only the phase reference.

The largest metric gives S1 (8 patterns) and S2 (16 patterns).
``p1_dec_ok`` is high when, for both fields, the margin between the best and
second-best metric is at least ``CTL_P1Q / 2^15`` of the best, and the map
holds exactly 384 carriers. ``p1_dec_fef`` is high for S1 = 010.
``p1_dec_frac`` and ``p1_dec_sidx`` repeat the detection.

The decode takes 57,023 core cycles from the last bin (``p1_awgn``), most of
them in the 129 integer passes of about 393 cycles.

2.7 Clear
---------

``ctl_restart`` or a low ``ctl_p1_en`` clears the correlator sums and the
ring fill count, stops the detection and decode state machines and drops a
job request that has not been accepted. Samples are still taken, and the ring
fills again from the next sample.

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
Metric history             1024 x 16     16,384      one 2048x39 macro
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
unit with a floating-point C-A-B detector run on the same 12-bit stream in
test ``p1_awgn`` (100 frames, AWGN 0 dB).

==============================  =====================  ==================  ==================  ==============================
Point                           Width                  Rounding            Saturation          Contribution against float
==============================  =====================  ==================  ==================  ==============================
Delayed product                 25 bits to 17          truncation          none needed         joint with the rows below
Shift phasor                    Q1.15, 16 bits         nearest             none                joint with the rows below
Running sums ``S``              44 bits                exact               none needed         joint with the rows below
Energy ``E``                    36 bits                exact               none needed         joint with the rows below
Normalized sums                 18 bits                truncation          yes                 joint with the rows below
Combined product to CORDIC      27 bits                truncation          none needed         joint with the rows below
CORDIC angle and magnitude      16 steps, 30 bits      truncation          none                frac rms 0.0205 against 0.0205
Metric ``mu``                   U1.15                  truncation          65,535              timing rms 19.4 against 19.1
Metric history                  16 bits, group of 4    maximum             none                included in the timing row
Bin limit and scale             17 bits signed         truncation          at ``L``            not measured
Gap sums                        26 bits                exact               none needed         not measured
Gap sums before squaring        16 bits                truncation          yes                 not measured
==============================  =====================  ==================  ==================  ==============================

The frac and timing figures are ``total offset error rms`` and ``timing error
rms`` of ``p1_awgn`` against its ``float reference`` line. The decode path has
no floating-point reference in the tests.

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
the metric divider is free for every sample.

The stimulus is built from the project table set with random S1 and S2, an
integer offset across -64 to 64 (the first two frames at 64 and -64) and a
fraction of 0.42 to 0.48 of either sign. Noise and CW power are set against
the P1 power. A frame is found when a detection lies within 128 samples of
the P1, or between the two paths of an echo widened by 128 samples, and the
decode is ok with the sent S1 and S2 and with ``int + frac`` within 0.1
spacings of the applied offset.
The test settings are ``CTL_P1THR`` 0.05, ``CTL_P1FRAC`` 1/2, ``CTL_P1LIM``
4 and ``CTL_P1Q`` 0.1.

The tests and their last measured results are listed below.

======================  ==============================================================  ==============  ==========
Test                    Condition                                                       Found           Target
======================  ==============================================================  ==============  ==========
``p1_awgn``             AWGN 0 dB                                                       100 of 100      99
``p1_cw_dc``            CW at DC at signal power, AWGN 0 dB                             100 of 100      99
``p1_cw_used``          CW on a map carrier at signal power, AWGN 0 dB                  100 of 100      99
``p1_cw_unused``        CW on an unused carrier at signal power, AWGN 0 dB              99 of 100       99
``p1_sfn_300``          0 dB echo at 300 samples, AWGN 0 dB                             97 of 100       95
``p1_sfn_512``          0 dB echo at 512 samples, AWGN 0 dB                             84 of 100       95
``p1_ctl``              restart, disable and reset in traffic, random initial state     8 of 8          8
``p1_ctl_verilator``    the same in the Verilator build                                 8 of 8          8
``p1_noise``            noise at the signal level in place of every P1                  0 detections    none given
======================  ==============================================================  ==============  ==========

``p1_noise`` runs the stream of 100 frames with filler in place of every
P1 and passes when no decode is reported ok. The requirements give no false
alarm figure, so the row has no target.

``p1_sfn_512`` misses its target and is a known issue. At a delay of 512
samples the two paths cancel in the C-A and A-B sums for half of the overlap,
the fractional offset is biased by up to about 0.13 spacings, and the
differential products of neighbouring carriers lose most of their
correlation. The CW targets are the AWGN target, because the requirements give
none of their own for CW.

In ``p1_ctl`` frame 3 is cut by a restart, frame 6 by a low ``ctl_p1_en`` and
frame 7 follows it before the ring has refilled, and these three must give no
decode. Frame 9 holds a core reset with a sample and a table write in the
first cycle after it and is left out of the count.

9 Limitations
=============

* The timing error of the centre rule is about 20 samples rms at 0 dB SNR,
  the same as the floating-point detector. For an echo the centre lies
  between the paths.
* An echo later than about 1,900 samples falls outside the 3,072 samples
  recorded after the trigger.
* Decoding is not reliable for a 0 dB echo near 512 samples (test
  ``p1_sfn_512``).
* A detection within 1,024 samples after the end of a history scan is not
  possible, and a second detection while a decode runs gets no job.
* The timing assumes consecutive ``smp_sidx`` values over the 4,096 samples
  of the metric history, as the resampler delivers them.
