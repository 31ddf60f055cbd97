==========================
bol_rsmp Resampler
==========================

1 Function
==========

``bol_rsmp`` takes the 24 MS/s stream of ``bol_adc``, removes the carrier
offset in a CORDIC derotator, filters the channel with a host-loaded 63-tap
filter, and resamples to the elementary rate with a cubic B-spline Farrow
interpolator. Each output sample carries a free-running 32-bit index
``rsmp_sidx``, which only the core reset clears.

The ports are listed below.

==================  ======  ======  ============================================
Port                Dir     Width   Description
==================  ======  ======  ============================================
``ctl_vec``         in      1024    control vector (``CTL_NOMF``, ``CTL_NOMT``)
``ctl_restart``     in      1       clears the carrier phase and the timing
                                    accumulator
``ctl_frq_off``     in      48      frequency offset from acquisition
``trk_frq``         in      48      signed loop correction, carrier
``trk_tim``         in      48      signed loop correction, timing
``gi_found_valid``  in      1       guard found, loads the starting value
``gi_found_off``    in      10      signed guard offset ``o``, 1/128 sample
``gi_found_log2``   in      4       ``log2(N)`` of the guard found
``tbl_*``           in/out          table bus, ``TBL_CHFILT`` only
``in_*``            in      16      24 MS/s stream, valid/ready
``rsmp_*``          out     12      elementary-rate stream, valid/ready
``rsmp_sidx``       out     32      absolute index of the output sample
``rsmp_stat``       out     64      status word, section 5
``rsmp_phase``      out     16      carrier phase, the upper 16 bits of the phase
                                    accumulator, to the image measurement of
                                    ``bol_chest`` (architecture, section 6.4)
==================  ======  ======  ============================================

2 Algorithm and Pipeline
========================

2.1 Derotator
-------------

The frequency word is ``CTL_NOMF + ctl_frq_off + trk_frq`` (``trk_frq`` sign
extended), in units of 24 MHz / 2^48 per sample, registered once per cycle.
The 48-bit phase accumulator adds the word once per input sample, so a change
of the word changes the rate and never steps the phase. Sample ``n`` after a
restart is multiplied by ``exp(-j 2 pi phase[n] / 2^48)`` with
``phase[n]`` the sum of the words of samples 0 to ``n - 1``, so a positive word
removes a positive frequency offset.

The upper 24 bits of the phase drive the CORDIC. The nearest multiple of 90
degrees is applied exactly and 16 pipelined iterations on 22-bit parts
(four guard bits) rotate by the residual. A multiply by 1/K (79594 in Q0.17)
and rounding give 18-bit parts in input LSBs. The whole pipeline holds while
its last stage waits for the channel filter.

2.2 Channel filter
------------------

The filter is a symmetric 63-tap FIR. Table word ``n`` (0 to 31) holds taps
``n`` and ``62 - n`` in bits [15:0] as signed Q1.15, and word 31 is the
centre tap. After reset the table holds a pass-through (centre 32767). Each
input sample takes one job of 16 steps over four multipliers (two a part),
which fits the 16.7 core cycles of a 24 MS/s sample. Table writes are
acknowledged in the next cycle, reads return the word sign-extended in the
acknowledge cycle, and ids other than ``TBL_CHFILT`` get no acknowledge and
zero data. The table must be written only while the channel is stopped.

The table is designed with the B-spline droop removed: the target response
is ``1 / sinc(f)^4`` in the passband (3.9 MHz) and zero from
``f_out - 3.9`` MHz (5.24 MHz for 9.14 MS/s), which leaves 0.17 dB of ripple
in the passband of the filter and Farrow together. Channel estimation removes
such linear distortion.

2.3 Farrow
----------

The interpolator is a cubic B-spline in Farrow form,
``6 y = ((c3 mu + c2) mu + c1) mu + c0``, with
``c0 = x[-1] + 4 x[0] + x[1]``, ``c1 = 3 (x[1] - x[-1])``,
``c2 = 3 (x[-1] - 2 x[0] + x[1])`` and
``c3 = 3 (x[0] - x[1]) + x[2] - x[-1]``. The timing accumulator is unsigned
Q4.44 in input samples and holds the position of the next output from
``x[0]``. For every input, if its integer part is zero an output is made with
``mu`` the upper 16 fraction bits and the step of section 2.4 is added,
and one is subtracted in every case. The step must be at least 1.0, and it is
2.0 or more at every elementary rate. The output is ``y`` divided by 16 with
rounding and saturation to 12 bits, so the output is the 16-bit input with
four LSBs rounded off.

2.4 Starting value of the sampling loop
---------------------------------------

The step is ``CTL_NOMT + t_0 + trk_tim``. The start ``t_0`` is zero after
reset and restart. When the guard-interval metric finds the guard with its
copy ``o`` samples from the lag ``N`` (bol_gi Guard Interval, Ring and
Windows, section 3.4), the received rate is off by ``-o / N``, and ``t_0``
is loaded with ``CTL_NOMT o / N``. The sampling loop of bol_trk then
measures and removes only the residual. ``gi_found_off`` gives ``o`` in
1/128 sample, at most 320 in magnitude, and ``o`` is zero below 16K.

The product of ``CTL_NOMT`` and ``|o|`` is formed by shift and add, one bit
of ``|o|`` a cycle, negated for a negative offset and shifted right
arithmetically by ``log2(N) + 7``. For a guard found in cycle ``c``, ``t_0``
is loaded at the end of cycle ``c + b + 1``, where ``b`` is the bit length
of ``|o|`` (at most nine), so the start is in use from cycle ``c + 11`` at
the latest. ``CTL_NOMT + t_0`` is registered before ``trk_tim`` is added, so a
change of ``CTL_NOMT`` or of the start reaches the step one cycle later than
a loop correction.

A restart takes precedence over the multiply. A ``ctl_restart`` in any
cycle from ``c`` to the cycle of the load cancels the multiply, and ``t_0``
stays zero until the next ``gi_found_valid``. A ``gi_found_valid`` in the
cycle of a ``ctl_restart`` is dropped, because it belongs to the acquisition
that the restart ends. A restart after the load clears ``t_0``. In every
case ``t_0`` is zero from the cycle after ``ctl_restart``, and the step is
nominal two cycles after that, well inside the 64 cycles that bol_ctl holds in
RESTART. A start loaded after the restart would otherwise carry the old
offset into the next acquisition. With 60 ppm left from the last one and a
signal that returns at -60 ppm, the guard search at 32K would face 120 ppm,
beyond the 85.3 ppm that its lags reach, and would find nothing until
``CTL_TOUT_LOCK``.

The product takes ``CTL_NOMT`` as it stands in the ``gi_found_valid``
cycle, and ``t_0`` is not formed again when ``CTL_NOMT`` is written during
the multiply or after it. The step is then the new ``CTL_NOMT`` plus a start
formed from the old one, which differs from the wanted start by ``t_0``
times the relative change of ``CTL_NOMT`` (0.6 ppm for a 1 % change at
60 ppm). A larger change, such as a new channel bandwidth, must be followed
by a restart, which clears ``t_0`` so that the next guard found starts from
the new step.

3 Fixed-Point Table
===================

The quantization points and their measured contribution are listed below.
Chain figures were measured at -12 dBFS, the derotator at -3 dBFS.

=========================  ==========  ==========  ==========  ============================  ================
Point                      Width       Rounding    Saturation  Contribution                  Measured by
=========================  ==========  ==========  ==========  ============================  ================
CORDIC phase               24 bits     truncation  wrap        98.0 dB SFDR                  rsmp_derot
CORDIC parts               22 bits     truncation  none        91.8 dB SNR against float     rsmp_derot
Derotator output           18 bits     nearest     yes         included above                rsmp_derot
Filter coefficients        Q1.15       nearest     none        84.5 dB against float taps    rsmp_chain
Filter output              18 bits     nearest     yes         included in chain figure      rsmp_chain
Farrow ``mu``              16 bits     truncation  none        included in chain figure      rsmp_chain
Farrow Horner terms        24 bits     truncation  none        included in chain figure      rsmp_chain
Output                     12 bits     nearest     yes         62.0 dB SNR, whole chain      rsmp_chain
B-spline images            float       none        none        67.4 dB at step 2.625         rsmp_design
Starting step ``t_0``      48 bits     floor       none        exact to section 2.4          rsmp_start
=========================  ==========  ==========  ==========  ============================  ================

The chain figure is dominated by the 12-bit output at -12 dBFS. The
frequency error of the derotator was 4.9e-4 Hz, measured by a phase fit
against the programmed word (rsmp_derot).

4 Tests
=======

The tests are listed below.

===================  ==============================================================
Test                 Checks
===================  ==============================================================
rsmp_chain           band-limited noise with a 150 kHz offset, table load and read
                     back, foreign table id, ``trk_frq`` and ``trk_tim`` changes in
                     traffic; every output against the float chain with exact
                     accumulators; the default simulator and Verilator
rsmp_backpressure    the same at 70 % output ready, rate assertion off
rsmp_derot           CW through the derotator, SNR, SFDR, frequency error
rsmp_restart         ``ctl_restart`` in traffic, ``rsmp_sidx`` continues by one
rsmp_design          channel filter stopband (65.8 dB, target 55) and B-spline
                     images of the loaded design, NumPy only
rsmp_start           a guard found in traffic at offsets of -2, -1.648 and +1.289
                     samples at 32K and -0.984, +2.5 and 0 at 16K: the step
                     equals ``CTL_NOMT + (CTL_NOMT o >> (log2(N) + 7))`` exactly
                     (-61.04 to +152.59 ppm), and a restart returns it to
                     ``CTL_NOMT``; at -2 samples at 32K and +2.5 at 16K (nine
                     bits) a restart in the ``gi_found_valid`` cycle and in
                     each of the 12 cycles after it: no start reaches the
                     step when the restart comes up to cycle ``c + 10``, the
                     step holds the start for one and two cycles at
                     ``c + 11`` and ``c + 12``, and is nominal 40 cycles on;
                     a ``CTL_NOMT`` write 4 cycles into the multiply gives
                     the new ``CTL_NOMT`` plus the start of the old one
===================  ==============================================================

The checker ``rsmp_chk`` asserts that the elementary-rate consumer never
refuses a beat, that a waiting beat holds, that ``rsmp_sidx`` advances by one
per beat, and the table bus rules. For the start it asserts that a restart
leaves no multiply running and ``t_0`` zero in the next cycle, and that
``t_0`` is zero whenever no ``gi_found_valid`` has been taken outside a
restart cycle since the last restart.

5 Status Word
=============

The fields of ``rsmp_stat`` are listed below.

=========  ==================================================================
Bits       Field
=========  ==================================================================
[31:0]     frequency word in use, bits [47:16]
[63:32]    timing step in use, bits [47:16]
=========  ==================================================================
