==========================================
bol_gi: Guard Interval, Ring and Windows
==========================================

1 Function
==========

``bol_gi`` holds a channel's sample ring, measures the guard-interval metric
during acquisition and runs the frame timing that places every FFT window and
requests one data job per symbol. It consists of the blocks listed below.

========================  ====================================================
Block                     Function
========================  ====================================================
``bol_gi_ring``           four-bank ring, write port, metric and transform reads
``bol_gi_rot``            rotation of transform reads older than a carrier step
``bol_gi_metric``         guard-interval metric over up to eight hypotheses,
                          peak search and period evaluation
``bol_gi_metric_corr``    read sequencer and metric pipeline (C0 to C6),
                          inside ``bol_gi_metric``
``bol_gi_metric_p2``      decision on the P2 guard at 16K and 32K, inside
                          ``bol_gi_metric``
``bol_gi_win``            frame flywheel, P1 gate, windows, job tags
``bol_gi_p1ev``           P1 detection and decode latch, echo filter,
                          acquisition reference, offset load floor, FEF phase,
                          inside ``bol_gi_win``
``bol_gi_align``          DVB-T frame alignment and pilot-phase latch, inside
                          ``bol_gi_win``
``bol_gi_base``           window base across locked P1s and the P1s of a T2
                          acquisition, inside ``bol_gi_win``
``bol_gi_link``           guard-interval grid against the frame timing of a
                          P1, inside ``bol_gi_win``
========================  ====================================================

The ports follow the ``u_gi`` instance of ``bol_demod``. The only parameter is
``MAX_FFT_LOG2``.

2 Sample Ring
=============

2.1 Write
---------

Every accepted sample is registered and written in the following cycle into
bank ``sidx % 4`` at word ``(sidx / 4) % (MAX_FFT / 2)``. Each bank is a
``bol_ram_sp`` of ``MAX_FFT / 2`` words of 24 bits (``{q, i}``). ``gi_widx``
is the index of the last written sample plus one.

``smp_ready`` is low only while the metric sequences the reads of the previous
sample, 3 cycles per active hypothesis, one per inactive one and two more.
With eight hypotheses this stays below the 33 cycles of the elementary rate,
and the bound checker asserts that a beat arriving 32 or more cycles after the
previous one is taken.

2.2 Read arbitration
--------------------

The banks serve three requesters with a fixed priority, listed below.

==========  ==================  =============================================
Priority    Requester           Access
==========  ==================  =============================================
1           ring write          one bank, the cycle after the sample is taken
2           metric read         one sample, while ``ctl_gi_en`` is high
3           transform read      four consecutive samples (``rr_*``)
==========  ==================  =============================================

``rr_gnt`` is withheld in any cycle that writes, that carries a metric read
or in which ``trk_rot_wait`` is high. The wait holds back the reads of a P1
job as well. They are never rotated, but holding them keeps ``rr_p1`` out of
the grant. Otherwise the request is granted in its own cycle. The banks
answer ``RING_RD_LAT`` = 2 cycles after the grant (the metric read takes its
sample then), and the transform read passes the rotator of section 2.3, so
``rr_valid`` follows exactly ``RING_RR_LAT`` = 6 cycles after the grant. A
read starting at index ``s`` addresses bank ``b`` at word ``s / 4`` plus one
when ``b < s % 4``, and the outputs are rotated by ``s % 4`` in the register
stage. The metric reads only while the channel has no windows enabled, so it
costs the transform port nothing in normal operation.

2.3 Rotation after a carrier step
---------------------------------

``bol_trk`` removes the fractional carrier residual in one step when the
guard is found (bol_trk Tracking, section 3.6.1). The ring then holds
samples derotated with the old carrier word, among them the P2 symbols of
the frame in which windows start. The step is reported on the ports listed
below, and every transform read of a sample older than the step index is
rotated so that the sample looks as if it had been derotated with the new
word throughout.

==================  ======  ======  ============================================
Port                Dir     Width   Meaning
==================  ======  ======  ============================================
``trk_rot_wait``    in      1       level, no transform read is granted
``trk_rot_valid``   in      1       pulse, a carrier step was made
``trk_rot_sidx``    in      32      step index ``s_step``, first sample derotated
                                    with the new word
``trk_rot_step``    in      16      step ``f``, one carrier = 2^16, signed
``trk_rot_log2``    in      4       ``log2 N`` of the step
``rr_p1``           in      1       with ``rr_req``, the read belongs to a P1 job
==================  ======  ======  ============================================

The first pulse after a restart is taken and arms the rotation. A second
pulse before a restart is ignored, and the bound checker asserts that none
comes. ``ctl_restart`` clears the step and disarms the rotation. A restart
in the cycle of a pulse wins, so that pulse is dropped and the first pulse
after the restart is taken.

Sample ``s`` of a granted read (lane ``j`` of a read at ``r`` holds
``s = r + j``) is multiplied by ``exp(+j 2 pi f d / (2^16 N))``, the phase
that the new word would have added to it, when the rotation is armed and
``d = s_step - s``, taken modulo 2^32, lies in ``0 < d < 2^(MAX_FFT_LOG2 +
2)``. The rotation is therefore continuous at the step index. Samples at or
after the index, reads while the rotation is not armed and reads of a P1 job
pass unchanged. A P1 job removes the fraction that ``bol_p1`` measured on
the samples as they were written, so its reads are never rotated.

The rotation is disarmed once ``ring_widx - s_step``, taken as a signed
32-bit difference, exceeds ``2 MAX_FFT + 64``. The ring holds ``2 MAX_FFT``
samples, so from then on no sample older than the step can be read. It stays
disarmed until the first pulse after the next restart. Without the disarm a
read made ``2^31 + x`` samples after the step would find ``d = 2^31 - x >
0`` again, and every window would carry a phase ramp of the step, a
frequency error of ``f`` (about 5 dB MER at 0.3 carriers) for the next 2^31
samples. The bound on ``d`` excludes that read as well while the rotation is
still armed, because a read of the ring never reaches more than ``2 MAX_FFT
+ 64`` samples before the step index.

The rotator ``bol_gi_rot`` sits after the ring and handles the four lanes of
a read in parallel, one read a cycle. Its stages are listed below, counted
from the grant.

=====  =======================================================================
Cycle  Operation
=====  =======================================================================
0      the read index and ``rr_p1`` are registered
1      ``d`` per lane from the step index less the lane (kept from the pulse),
       the lanes to rotate, and the product of ``f 2^(15 - log2 N)`` with
       the low 9 bits of ``d``
2      the product with the high bits of ``d`` added to it with ``2^18``,
       bits 30 to 19 kept as the phase, 4,096 steps a turn rounded to
       nearest; the bank data arrive
3      sine and cosine magnitudes from a quarter-wave table of 1,025
       entries, Q1.14 (``rtl/common/gen_sine.py``), with their signs, 1 and 0
       for a lane that passes
4      four products a lane with the magnitudes
5      the signs applied, sums rounded by the Q1.14 scale and saturated to
       12 bits
=====  =======================================================================

The phase product takes ``d`` to ``MAX_FFT_LOG2 + 3`` bits, one more than
the bound needs. A lane that passes gives ``(x 2^14 + 2^13) >> 14
= x``, so it leaves the rotator unchanged. The error of a rotated sample is
at most half a phase step on a full-scale sample and the two roundings,
3 LSB against a floating-point rotation in ``gi_ring_rot``, where the
rotated samples, uniform over the full 12-bit range, come to 66.8 dB
signal to error.

The bound checker asserts that a restart leaves the step cleared and the
rotation disarmed, that every rotated lane has ``d`` below the bound and is
not of a P1 read, and that no lane is rotated while the rotation is
disarmed. ``gi_ring_rot`` raises a restart in the cycle of a pulse and
checks that the pulse is dropped and the next one taken. It then presets the
write index ``2^31 + 64`` samples past an 8K step with the rotation still
armed, and later past the disarm point and on to just below the step index
modulo 2^32, where every distance lies within the bound. Every read after
each preset is checked unrotated.

``bol_trk`` raises ``trk_rot_wait`` the cycle after ``gi_found_valid`` and
drops it with the pulse. The bound checker asserts that no transform read,
P1 reads included, is granted while the wait is high. ``bol_ctl`` enables
windows only after the guard found, so no window read can be granted before
the wait starts, which the bound checker asserts for the cycle of
``gi_found_valid`` and the next. A P1 job can be loading then, so its reads
are allowed in those two cycles.

3 Guard-Interval Metric
=======================

3.1 Algorithm
-------------

For each hypothesis ``h`` (FFT size ``N``, guard ``N_G``) the metric of the
adaptive guard-interval synchronization reference (section 3) is evaluated
at every sample ``m``, with the correlation taken at the lags ``N + d`` for
``d`` from ``-S`` to ``S``::

    P_d(m) = sum_{k=m-L+1}^{m} r_k conj(r_{k-N-d})
    E(m)   = sum_{k=m-L+1}^{m} |r_k|^2 + |r_{k-N}|^2
    M(m)   = max_d |P_d(m)| - rho / 2 * E(m)

The span ``S`` is 2 at 32K, 1 at 16K and 0 at the smaller sizes, and 0 for
a hypothesis whose guard is below 64 samples. The lag of the largest
magnitude is the lag of the sample, the shortest lag winning a tie, and it
travels with the peak, together with the larger of the magnitudes at the
two neighbouring lags less the smaller one and the side of the larger. A
neighbour outside the span counts as zero. Section 3.4 gives the reason
for the lags. ``E`` is formed at the lag ``N`` only, because the energy of
a few samples more or less changes it by far less than the magnitude
approximation.

``L`` is the filter length, initially ``N_G``. The sums are kept as sliding
sums. Each sample adds the new terms from the incoming sample and
``r[m-N-d]``, and subtracts the terms leaving the window, recomputed from
``r[m-L]`` and ``r[m-L-N-d]``. Only ``r[m-N+S]``, ``r[m-L]`` and
``r[m-L-N+S]`` are read from the ring. The copies at the longer lags are the
reads of the previous ``2 S`` samples, kept in two short lines per
hypothesis. The lines hold samples of another time when a hypothesis starts,
so for its first ``2 S`` samples after ``ctl_gi_en`` rises or a restart the
sums are held empty. After a clear the sums fill for ``L`` samples before
anything is subtracted, and only full sums take part in the peak search.
``L`` is at least 16 wherever ``S`` is not zero, so the lines have been
refilled with the new ``L`` before a window that was cleared for a shorter
length is full.

The samples are cut into periods of ``N + N_G`` from the first sample the
hypothesis processes. The first maximum of ``M`` in each period (strictly
greater) is the period's peak. A period whose every sample had a full sum is
evaluated as follows.

1. The normalized peak ``q = 2 |P| / E`` is formed in Q0.12 by a 13-step
   restoring division, saturated at 4,095 (0 when ``E`` is zero).
2. ``rho`` is the running average of ``q``. The first evaluation sets it, and
   later ones move it by ``(q - rho) >> s`` with ``s`` the smaller of
   ``floor(log2(n))`` and ``CTL_GIAVG``, ``n`` being the number of earlier
   evaluations. The average therefore grows to ``2^CTL_GIAVG`` symbols.
3. The peak is tested against the run of the hypothesis. A run starts at a
   peak with ``q >= CTL_GITHR``, its anchor ``a``, and counts symbol
   positions from it. Position ``k`` lies at ``a + k (N + N_G)``, and ``k``
   is the position expected next. Position ``k - 1`` is the previous
   position, counted or missed. The peak ``p`` is consistent when it lies
   within ``T = N_G / 2 + N_G / 4`` of position ``k``, or of position
   ``k + 1``, which is then the position counted. A peak within ``T`` of position ``k - 1`` is the
   symbol already counted, seen again because its peak reached across the
   period boundary. It is ignored, neither hit nor miss, and ``k`` stays.
   For T2 a peak in none of the three windows is taken as a carry when
   ``p - a - k (N + N_G) - 2,048 + j (N + N_G)`` lies within ``N_G / 4 +
   min(N_G - L, N_G / 4)`` for ``j`` = 0, 1 or 2, because a P1 of 2,048
   samples between the two moves every later symbol by its length. The
   narrower window keeps a drifting wrong guard from being carried on by
   chance. ``N_G - L`` is the width of the plateau of a shortened filter,
   on which the anchor and the carried peak can lie at opposite ends, and
   the bound of ``N_G / 2`` keeps the window clear of the next symbol at
   2K, whose carry offset for ``j`` = 1 is ``N_G``. The anchor then
   moves to ``p - k (N + N_G)``, and the carry waits for the P1
   confirmation described below. A carry is refused while an earlier one of
   the run still waits. A peak that lies in a carry window and in one of the
   three others is taken as a carry when a P1 detection held at its
   evaluation confirms it and no earlier carry waits, and by its position
   otherwise. A consistent peak with ``q >= CTL_GITHR`` is a hit. A taken
   carry with ``q >= CTL_GITHR`` is a hit at position ``k`` of the moved
   anchor, and ``k`` then advances by one. A carry below the threshold is a
   miss and leaves the anchor where it was.
4. A peak that is neither a hit nor ignored is a miss, and ``k`` advances by
   one. Up to two misses in a row are passed over and the run goes on,
   because a P1 spoils the sums of two periods. A third miss in a row ends
   the run, and the peak becomes the anchor of a new run if ``q >=
   CTL_GITHR``. A hit clears the count of misses. An ignored peak leaves it
   as it is, so misses on either side of it are in a row (a hit, a miss, a
   late peak of the missed symbol and two more misses end the run).
5. If ``rho`` and ``q`` are both below ``CTL_GITHR``, or a run has just
   ended, and ``L`` is above ``N_G / 4``, ``L`` is reduced by ``N_G / 8``
   (at least 1, never below ``N_G / 4``), the sums are cleared and the run
   is dropped. This is the adaptive filter length of the reference. A low peak and a peak that
   wanders from symbol to symbol both show ISI. A FEF part pulls ``rho``
   below the threshold, and it recovers only over several symbols after the
   FEF part, so a peak at or above the threshold holds ``L``. A clear there
   would lose the first symbols of the frame. Under a strong echo inside
   the guard the full-length metric has a plateau as wide as the echo delay,
   and the shorter filter narrows it toward the part of the guard that both
   paths share. ``L`` is never increased during an acquisition. The metric
   runs only until the first hypothesis is found, and ``ctl_gi_en`` rising
   sets ``L`` back to ``N_G``. At 16K and 32K in T2, ``L`` is not reduced
   before the decision on the P2 guard of section 3.5 is made or refused.
6. The hypothesis is found when its run holds ``GI_RUN`` = 12 hits and no
   carry of the run waits for confirmation.

A peak on the last sample of its period was still rising there, so the
period boundary cut it, and the true peak of that symbol lies in the next
period. When the anchor of a run or a carry is such a peak, and the next
peak is ignored as the symbol already counted with ``q >= CTL_GITHR``, the
anchor moves to that peak, so that position ``k - 1`` lies at it. A grid
left on the rising edge would put the carry at the next P1 outside its
window. Counting positions rather than periods keeps the
place of a peak against the period boundaries from turning into misses. A
peak cut at the end of a period, or a metric plateau that spans the
boundary, gives two evaluations of one symbol in adjacent periods, and the
period after them can hold the peak of the symbol after next. Counted by
periods, the repeated symbol put every later peak one period off, so a run
carried onto a cut peak ended after three misses. Each period still gives
one peak, so where a plateau spans the boundary some symbols go uncounted
and a run needs more periods to reach 12 hits.

The run length and the tolerance are chosen so that a hypothesis whose period
differs from the signal's drifts out of its run before it is found. A
position is counted once at most, and the anchor moves only at a run start,
a carry or a cut peak of the same symbol, so the drift bound below holds for
positions as it held for periods. Two
listed guards of one FFT size differ by at least ``3 N / 256`` (1/16 and
19/256). Twelve periods of that drift exceed the tolerance of either guard
plus the wander of the true peak on a 0 dB echo inside the guard once ``L``
has shrunk. The replaced rule
compared each peak with the previous one only, so a guard one step longer
than the signal's (19/128 against 1/8) passed its test at every period and
could be found first.

A carry at peak ``p`` is confirmed by the last P1 detection of the channel
(``p1_det_valid``, start ``s`` from ``p1_det_sidx``) when
``2,048 + N / 2 <= p - s <= 2,048 + 4 N``. The lower bound places the P1
wholly before the symbol whose guard correlates at ``p``, and the upper bound
allows the two misses of step 4 and the wander of the peak. The test is made
at every evaluation of the run, against the detection held at that time,
which a restart does not clear. A carry still unconfirmed when a peak ``P1_WAIT`` = 8,192 samples or more past
it is evaluated ends the run as a third miss does, and that peak is not a
hit. A detection arrives about 4,810 samples after its P1 start, and at most
``D + 6,178`` after it (section 4.2), which is often after the first peak
past the P1 has been evaluated. The carry is therefore taken at once and
confirmed later, rather than refused until the detection is there, because
a refused carry costs a miss and the run would end at 1K. A carried peak
lies at least ``2,048 + N / 2`` samples after its P1 start, so the wait
covers an echo delay ``D`` up to ``4,062 + N / 2``.

The two windows of step 3 overlap when ``N_G`` exceeds 2,048 samples, and
from ``N_G`` = 2,731 samples ``T`` reaches 2,048, so the carry itself lies
within the tolerance (16K 1/4, 32K 1/8 and 32K 19/128). A carry taken as
consistent leaves the anchor on the grid before the P1, so after the next
P1 the peaks lie 4,096 samples off and the run ends. A T2 frame of fewer
than 12 symbols then never completes a run, and the guard is never found.
The confirmed carry is given precedence to avoid this. Up to 8K the guard
is at most 2,048 samples, and at the full filter length the windows meet at
most in one boundary sample. A shortened filter widens the carry window, and
from a guard of 1,639 samples (8K 1/4) the windows then overlap, where the
same precedence decides.
From 16K a period is longer than ``P1_WAIT``, so an unconfirmed carry ends
its run at the next evaluation. This costs nothing there, because the
detection arrives before the carried peak itself for an echo delay ``D`` up
to ``N / 2 - 4,130``.

The carry is tied to a detected P1 because a wrong guard can otherwise ride
it between P1s. At 2K the carry offset for ``j`` = 1 is ``2,048 - (N +
N_G)``, which is ``-N_G`` of the hypothesis, and the peaks of a guard one
step longer than the signal's drift through it under a 0 dB echo near the
guard length. Without the confirmation 19/128 was found for a 2K 1/8 signal
with a 0 dB echo at 248 samples, and for the same case at 8K. The unit cases
``t2_echo_248_2k_seed*`` of section 6 hold such signals.

The first hypothesis to be found pulses ``gi_found_valid`` with its guard,
``log2(N)``, ``gi_found_sidx = peak + N_G - L + 1``, the start of the
symbol that follows the peak, and ``gi_found_off``, the offset of the copy
from the lag ``N`` in 1/128 sample (section 3.4).

The run also gives the middle grid of the guard found, which the window
unit uses in T2 acquisition (section 4.2). Every peak of the run is placed
on the run's nominal grid, which starts at the anchor, steps by
``N + N_G`` and moves by exactly 2,048 less whole periods at a carry. Of
the anchor and the first 12 hits, the earliest and the latest peak on that
grid are kept. The anchor is the one after a move to an uncut peak. A hit
on the last sample of its period, a carry included, enters this set only at
the next evaluation. It enters in its own place, or in the place of the next
peak when that peak is ignored as the same symbol with ``q >= CTL_GITHR``.
Otherwise the rising edge of a cut carry, up to ``N_G / 4`` before the true
peak, would pull the middle early. The middle of the two, rounded up, is
mapped to a symbol start by ``peak + (N_G - L) / 2 + 1`` and passed on as an
offset from ``gi_found_sidx`` in the cycle after ``gi_found_valid``,
together with the start of the P1 detection that the grid is linked to.
That is the last detection whose start precedes the peak of the run's last
hit. The hit is evaluated at the end of its period, up to ``N + N_G - 1``
samples after its peak, so where a period is longer than about 4,811
samples (4K 1/4 and every guard from 8K) a P1 that starts just after the
peak can be detected before the evaluation. The detection before the last
one is kept for that case. Under a 0 dB pair inside the guard the
per-period peak wanders over the plateau between the two paths, and a
filter shortened by step 5 spreads it further over the part of the guard
that it does not fill, so the last peak can lie anywhere on that plateau
while the middle lies near the midpoint of the paths. The mapping of
``gi_found_sidx`` puts the peak at the start of that spread and the middle
grid at its centre. Of an unequal pair the plateau is dominated by the
stronger path, and the middle lies near it. A guard decided on the P2
guard (section 3.5) gives an offset of zero.

``gi_corr`` carries one beat for every sample and active hypothesis while
``ctl_gi_en`` is high: the sliding guard sum at the lag whose magnitude is
largest for that sample (``N`` at 1K to 8K, one of ``N - 2`` to ``N + 2`` at
32K and ``N - 1`` to ``N + 1`` at 16K), the hypothesis, the sample index,
the window energy at lag ``N`` and a flag that is set once the sum spans a
whole guard. Its fields are the ``GIC_*`` names of the shared RTL
definitions, and ``bol_trk`` takes the fractional carrier step from it
(Tracking, section 3.6.1).

``CTL_GIHYP`` words ``0`` to ``CTL_GIN - 1`` with a non-zero guard are used.
For T2 only hypotheses whose size equals the size from S2 of the last decoded
P1 are active. For DVB-T (``CFG_DVBT``) all are. The set is fixed when
``ctl_gi_en`` rises, which also clears every sum and average. A hypothesis
starts only once the ring has been written ``N + N_G`` times since reset or
restart, so the metric never reads a ring word before it is written.

3.2 Pipeline
------------

The read sequencer issues the three reads of each active hypothesis in turn.
Each read carries its hypothesis and slot to the return. The lags cost no
read, so the sequencer takes the same cycles as with a single lag. Every
collected hypothesis is then worked in three passes of two lags each (lags
``-2, -1``, then ``0, 1``, then ``2`` at 32K), and the arithmetic runs in the
stages listed below.

======  ====================================================================
Stage   Operation
======  ====================================================================
C0      collect ``r[m-N+S]``, ``r[m-L]``, ``r[m-L-N+S]`` with the sample,
        and the lines of the hypothesis, which shift the new reads in
CP      pass select: the copies of the two lags of the pass
C1      sixteen 12 x 12 products and four squared magnitudes
C2      new and leaving terms of the two ``P_d`` and of ``E``, entries read
C3      sliding sums, 40 bits, entries written
C3A     ``|Re|``, ``|Im|`` of both lags
C4      ``|Re|`` and ``|Im|`` ordered, ``rho x E`` in two 12 x 20 products
C5      magnitude approximation of both lags, weight ``rho E / 2``
C6A     larger magnitude of the pass
C6B     largest magnitude of the three passes and its lag
C6      metric ``M``, magnitudes of the two neighbouring lags
C6N     larger neighbour less the smaller and its side
C7      peak and period bookkeeping, evaluation request
======  ====================================================================

The hypothesis select, the three-input sum and the negation do not fit one
cycle of the core clock, so they are spread over three stages. The entries
of the hypothesis (the two ``P_d`` of the pass, ``E`` and the fill count)
are registered in C2, C3 forms the sums with and without the leaving term
and the fill picks one, and the absolute values have a stage of their own.
The fill, the clear and the line warm-up are taken in the first pass and
held for the other two, so that every lag of a sample sees the same window.
``E``, the fill and the weight are updated and formed in the first pass
only, which reads ``rho`` at the same point of the sample as a single lag
would. An entry is read one cycle before it is written, which is safe
because the returns that complete a hypothesis are at least three cycles
apart (three reads each), and the three passes of one hypothesis therefore
end before the next one is collected. The bound checker asserts this
spacing. A fill clear at ``ctl_gi_en`` or restart in the cycle of the read
is applied to the registered count. The read sequencer, the lines and
stages C0 to C6, with the sliding sums, sit in ``bol_gi_metric_corr``. The
hypothesis set, the span, ``L``, ``rho`` and the clear flags are held in
``bol_gi_metric``, which also runs C7 and the evaluation, and they are
passed down as flat vectors. Samples may overlap in the pipeline, because
the entries of a hypothesis are read and written only in C2 and C3.
Evaluations are served one at a time, lowest hypothesis first, in 16 cycles
each.

The lags add eight 12 x 12 multipliers to the eight of a single lag, 64
correlation sums of 40 bits, 64 line words of 24 bits, the neighbour
difference of 40 bits at the peak and at the evaluation of each hypothesis,
a second 13-step division beside that of ``q``, and six cycles from the
collection to ``M``. The sums are held for five lags at all eight
hypotheses, because any hypothesis word can name a 32K size. Their arrays
are indexed by the hypothesis and a 3-bit slot, and the three slots past
the fifth lag are never written and hold their reset value.

3.3 Fixed point
---------------

The quantization points of the metric are listed below. The figures come from
the tests of section 6, which compare the quality of every evaluated peak
with a floating-point ``2|P|/E`` over the same samples.

========================  ==========  ==============  ===========  ===================================  ==========================
Point                     Width       Rounding        Saturation   Measured against float               Test
========================  ==========  ==============  ===========  ===================================  ==========================
products and terms        25 bits     exact           none         exact                                all metric tests
sliding sums              40 bits     exact           none (1)     exact                                all metric tests
``|P|``                   40 bits     approximation   none         within 3 % by construction           not measured alone
weight ``rho E / 2``      40 bits     floor           none         not measured                         not measured
quality ``q``             Q0.12       floor           4,095        0.0133 (AWGN 15 dB), 0.0111 (3 dB)   ``gi_metric_dvbt_awgn``, ``gi_metric_dvbt_2k_low_snr``
average ``rho``           Q0.12       floor shift     none         not measured                         not measured
fine offset ``f``         Q0.7        floor           none         within 0.14 samples of the copy at   ``gi_metric_t2_frames_*``
                                                                   60 ppm (section 3.4)
========================  ==========  ==============  ===========  ===================================  ==========================

(1) 8,192 terms of at most 2^24 fit in 37 bits.

3.4 Sampling offset
-------------------

The metric correlates every guard sample with its copy ``N + d`` samples
later. A relative sampling offset ``e`` moves the copy to ``N (1 - e)``, and
with ``K`` occupied carriers the correlation at a lag that misses the copy
by ``x`` samples is scaled by::

    c(x) = |sin(pi K x / N) / (K sin(pi x / N))|

At an SNR ``s`` the quality ``q`` of the true peak is about
``c(x) s / (1 + s)``. A peak counts as a hit only with ``q >= CTL_GITHR``,
so the guard decision accepts an offset only while the lag nearest to the
copy keeps ``c(x)`` above ``CTL_GITHR``. With a single lag ``N`` the copy
lies ``N e`` samples off, which allowed at most 49.6 ppm at 16K and 24.8 ppm
at 32K, below the 50 ppm of the requirements. The lags of section 3.1 keep
the nearest lag within half a sample of the copy up to ``S + 0.5`` samples,
so ``c(x)`` stays at 0.72 or more to 60 ppm at every size. Nothing corrects
the offset ahead of the metric, because the sampling loop of bol_trk starts
only after the guard is found.

The figures for ``CTL_GITHR`` = 1,638 (0.4) without noise are listed below.
They are computed from ``c(x)`` with ``K`` of the normal and extended modes
(6,817 and 6,913 at 8K, 13,921 and 14,173 at 16K, 27,841 and 28,225 at
32K), not measured. Sizes up to 4K keep more margin than 8K.

========  ====  =====================  =====================  ======================
FFT size  S     ``N e`` at 60 ppm      Lowest ``c(x)`` to     Largest offset, normal
                (samples)              60 ppm, normal / ext.  / extended (ppm)
========  ====  =====================  =====================  ======================
8K        0     0.49                   0.747 / 0.740          99.2 / 97.8
16K       1     0.98                   0.729 / 0.720          109.6 / 108.7
32K       2     1.97                   0.729 / 0.722          85.3 / 85.0
========  ====  =====================  =====================  ======================

The lowest ``c(x)`` lies where the copy falls half-way between two lags. The
largest magnitude over the lags takes the largest of ``2 S + 1`` noise
terms where no guard correlates, so the metric of a wrong hypothesis rises a
little above that of a single lag. The run rule of section 3.1 does not rely
on the level of a wrong peak.

The peak that declares the guard measures the offset. With ``B`` the
magnitude at its lag ``d``, ``D`` the larger neighbour less the smaller and
``u`` = +1 when the larger neighbour lies at ``d + 1`` (-1 otherwise), the
copy lies at::

    o = d + u f,    f = D / (B + D)

from the lag ``N``, and ``e = -o / N``. ``f`` is at most 1/2 and is taken
to 7 bits from a 13-step restoring division made at every evaluation beside
that of ``q``. ``gi_found_off`` gives ``o`` in 1/128 sample, and
``bol_rsmp`` starts the sampling loop from it (bol_rsmp Resampler, section
2.4). The sampling pull-in of bol_trk (Tracking, section 3.9) removes the
rest. For the correlation shape ``c(x)`` without noise the estimate is
within 0.044 samples (1.3 ppm) at 32K and 0.099 samples (6.0 ppm) at 16K
at 50 ppm, and within 0.14 samples (4.3 ppm at 32K, 8.5 ppm at 16K) up to
60 ppm, where the copy lies next to the outermost lag and its outer
neighbour is missing. At 8K and below ``o`` is 0 and the start is the
nominal step.

3.5 Decision on the P2 guard
----------------------------

At 16K and 32K a run of section 3.1 needs 13 symbol periods, which at the
frame lengths of the tests is more than the three frames after the first
P1 that the synchronization requirement allows for the first data cell. A
T2 guard of these sizes is therefore also decided on the guard of one P2
symbol, whose start is known from the P1 timing. The run goes on beside it
and decides when the P2 decision is refused. DVB-T and the T2 sizes up to 8K
decide by the run alone.

The P2 symbol starts at ``a = s + 2,048``, ``s`` being the start of a
decoded T2 P1 (``p1_dec_sidx``, from a decode that is ok and not a FEF P1) of
the size of the hypothesis set. Its guard copy begins at ``a + N``. The
sliding sum of hypothesis ``h`` at sample ``a + N + N_G(h) - 1`` spans the
copy from its start to the guard of ``h``, provided that its filter length
is still ``N_G(h)``. Sorted by guard, the active hypotheses ``G_1 < G_2 <
... < G_K`` cut the copy into segments ``[G_(i-1), G_i)`` with ``G_0 = 0``,
and one more segment ``[G_K, G_K + G_1)`` past the longest guard is taken
from the longest hypothesis at ``a + N + G_K + G_1 - 1``. With ``M_i`` and
``E_i`` the best-lag magnitude and the energy of those beats, a segment has
the quality::

    q_i    = 2 (M_i - M_(i-1)) / (E_i - E_(i-1))            i = 1 .. K
    q_tail = 2 (M_tail - M_K + M_1) / (E_tail - E_K + E_1)

formed in Q0.12 by the division of section 3.1 (0 when the difference of
magnitudes or energies is not positive). All sums of a size share the lags,
and the phase of the guard correlation is the same over the whole guard,
so the growth of the magnitude from one guard to the next measures the
segment between them. Inside the guard a segment correlates with the level
``c`` of the true peak (section 3.4), and past the guard it gives noise
only.

The segments are taken in time order, which is the order of the guards. A
hypothesis whose guard equals that of the segment before adds an empty
segment and is passed over.

1. A segment other than the tail is high when ``q_i >= CTL_GITHR`` and
   ``8 q_i >= 7 qmax``, ``qmax`` being the largest quality of the segments
   so far, this one included. A high segment becomes the candidate.
2. A segment is low when ``4 q_i`` is at most the quality of the
   candidate. A low segment leaves the candidate standing.
3. A segment that is neither high nor low drops the candidate.
4. After the tail, the guard of the candidate is found if every active
   hypothesis gave its beat at the end of its guard, every beat had a full
   sum at the filter length ``N_G``, and, for a candidate at the longest
   guard, the tail was low. Otherwise the decision is refused.

The tail is judged only behind the longest guard. Its window, the longest
guard moved on by the shortest, holds no part of a guard that ends at the
shortest, and the magnitude of a sum of noise over the longest guard is not
a projection on the phase of the guard. At 32K with 1/128 sent the tail
read 0.181 against a low limit of 0.249 (``gi_metric_t2_p2_32k_g256``), and
the float sweep at 16K with 1/128 sent refused five stimuli of six before
the rule was narrowed. Behind a shorter candidate the segments up to the
longest guard already show where the correlation stops.

A found guard pulses ``gi_found_valid`` as in section 3.1, with
``gi_found_sidx = a + N + N_G``, the quality of the candidate segment in
``gi_stat`` and the fine offset of section 3.4 formed from the lag and the
neighbouring magnitudes of the candidate beat. The decision made in the
same cycle as a run found wins, and only one guard is found a search.

Only the first decoded P1 whose P2 start ``a`` lies at or after the first
sample processed since ``ctl_gi_en`` rose arms the decision, and there is
one decision a search. The P2 symbol of the P1 that started the
acquisition does not qualify: it was written to the ring before the P1
offset took effect, so its guard and its copy carry different carrier
offsets, and the guard search starts only after that P1 is decoded. The
decision is therefore made on the P2 symbol of the next frame, which is
also the first frame whose L1 the windows can deliver (architecture,
section 4.2). Until
the decision is made or refused, the filter length of every hypothesis stays
at ``N_G`` (step 5 of section 3.1 does not shorten it), so that the sums
span the guard from its start. A beat past the end of the tail refuses the
decision, which bounds the hold when a hypothesis has not started.

The decision time after the start ``s`` of the P1 whose P2 symbol decides
is listed below for the seven T2 guards of the size listed, at 9.1429 MS/s.
The division and the offset take about 30 more cycles.

========  =================================  ===================  =========
FFT size  Decision sample                    Samples after ``s``  Time (ms)
========  =================================  ===================  =========
16K       ``s + 2,048 + N + 4,096 + 128``    22,656               2.48
32K       ``s + 2,048 + N + 4,864 + 256``    39,936               4.37
========  =================================  ===================  =========

Where the decision is refused, the run decides, at the earliest 13 symbol
periods after the search starts.

The guards of a T2 size lie at least 128 samples apart, and the thresholds
come from the following margins.

* Noise. Past the guard a segment of ``L`` samples gives ``q`` with an rms
  of about ``1 / sqrt(2 L)``, which is 0.063 for the tail of 128 samples at
  16K and 0.044 for the tail of 256 samples at 32K. The low threshold of a
  quarter of the candidate (0.25 for ``c`` near 1, 0.18 where ``c`` is 0.72
  at 60 ppm) lies 2.8 rms or more above it, and a noise segment that misses
  it refuses the decision rather than changing it. A segment past the guard
  that reached 7/8 of ``c`` would take 10 rms or more.
* P1 timing. An error of ``e`` samples moves every segment end. A late P1
  lowers the last segment inside the guard to ``1 - e / L`` of its level,
  and an early one raises the first segment past it to ``e / L``. The first
  stays high for ``e`` up to an eighth of its length and the second low for
  ``e`` up to a quarter of its length. The tightest cases are 24 samples
  late at 16K (the 192 samples from 1/16 to 19/256) and 32 samples early
  (the tail of 128 samples behind 1/4), and 48 and 64 samples at 32K. The
  timing error of the P1 detector is about 20 samples rms at 0 dB SNR
  (bol_p1 P1 Detector and Decoder, section 9).
* Echo inside the guard. With a 0 dB echo at delay ``D < N_G`` the P1
  timing lies between the paths (bol_p1 P1 Detector and Decoder, section
  2.3), and the guard correlation seen from it is at half the level over
  ``D / 2`` before and after the guard edge and full between. A segment
  past the guard that holds part of the half level is neither high nor
  low unless that part is short, and the decision is then refused. The
  rule was computed without noise for every T2 guard of both sizes at
  delays in steps of 8 samples, with the timing at the midpoint. It finds
  the guard sent for every delay up to the figure listed below and refuses
  beyond, and it finds no other guard at any delay.

  ========  ===================================================================
  FFT size  Largest delay found, by guard sent (samples)
  ========  ===================================================================
  16K       128: 120, 512: 352, 1024: 168, 1216: 96, 2048: 344, 2432: 192,
            4096: 120
  32K       256: 248, 1024: 712, 2048: 344, 2432: 192, 4096: 688, 4864: 232
  ========  ===================================================================

  With the timing on one path, or a quarter of the delay off the midpoint,
  the same computation gives the next longer guard for delays of 0.94
  ``N_G`` or more. There the two guards overlap into one correlation at
  half the level, which a single symbol cannot tell from a longer guard.
* Sampling offset. The best lag of section 3.4 holds ``c`` at 0.72 or more
  to 60 ppm at both sizes, and every segment of one decision shares it.

A refused decision costs the time the run takes, which is the decision time
before this rule (``t2_awgn_32k`` gave its first data cell five frames after
the first P1). A wrong guard from the P2 decision is not corrected by the
run, because the search stops at the first guard found. The P1 timing check
of section 4.2 then compares the next P1 against a wrong symbol period and
will in most cases report a slip, which restarts the acquisition.

4 Frame Timing and Windows
==========================

4.1 Symbols and jobs
--------------------

A frame starts at a sample ``f`` (T2: decoded P1 plus 2,048; DVB-T: the
guard-interval result). Symbol ``k`` starts at ``f + k (N + N_G)`` and its
window at ``f + k (N + N_G) + N_G - CTL_WADV + offset - b``, where ``b`` is
the window base of section 4.3.1. Once ``gi_widx`` has passed the window end,
the job is requested with the tag fields below.

===============  ==============================================================
Field            Value
===============  ==============================================================
``JT_CH``        ``ch_id``
``JT_KIND``      ``KIND_DATA``
``JT_LOG2``      size from S2 (acquisition), ``CFG_LOG2`` (locked), or the
                 guard-interval result (DVB-T acquisition)
``JT_FRM``       frame counter, stepped at every frame start
``JT_SYM``       ``k``, 0 for the first P2 symbol
``JT_STYPE``     P2 for ``k < N_P2``, FC for the last symbol of a locked frame
                 with ``CFG_FC``, DATA otherwise, TDATA for DVB-T, PROBE for
                 the window probe of section 4.2.1
``JT_BANK``      ``cfg_bank`` latched two cycles after the frame start pulse
``JT_WSTART``    window start
``JT_WOFF``      offset in force when the window was computed
``JT_GI``        guard in use
``JT_DISC``      first job after reset, restart, a skipped window or a
                 cancelled stretch, never on a probe
``JT_FRAC``      0
``JT_BUDGET``    ``(N + N_G) * CTL_CPS >> 8``, saturated to 24 bits, shifted
                 right by 2 more on a probe
``JT_GEN``       ``ctl_gen``
``JT_BIN0``      ``(-(K_total - 1)/2 - CTL_CPRNG) mod N``
``JT_NOUT``      ``K_total + 2 CTL_CPRNG``
``JT_K0``        ``-CTL_CPRNG``
``JT_NOPHASE``   one bit, set on a DVB-T job requested while ``gi_sp_ok`` is
                 low (section 4.4), clear on a T2 job
===============  ==============================================================

The fields are packed from bit 0 in the order of the table, with the widths
of ``bol_defs.vh``. ``JT_NOPHASE`` is the top bit (``JT_W - 1``, bit 184 of
the 185-bit tag). P1 jobs carry it clear.

A request of ``bol_trk`` replaces the offset as section 4.3.1 gives. The
window of the next symbol not yet requested is recomputed with it, so a job
carries the offset that placed it.

Every window is requested, however long the job port has held it back.
``bol_fft`` drops a job whose samples have been overwritten in the ring when
it starts its load, and the drop is counted, raises ``EV_OVERRUN`` and
releases the waiting symbols of ``bol_chest`` (Architecture, section 4.3).
No symbol is therefore lost before the ring overruns.

A frame that starts from the idle state, from the last reference when
windows are enabled, can begin long before ``gi_widx``. Until its first job is
requested (a probe counts as that job), a window that ended more than
``MAX_FFT`` samples or started more than ``3 MAX_FFT / 2 - 64`` samples
before ``gi_widx`` is skipped, and the next job carries ``JT_DISC``. No
port held these windows, so their skip is not counted as a drop. The bound on the start is the reach of the overrun
check of ``bol_fft``, ``2 MAX_FFT - 64`` samples behind the write index,
less ``MAX_FFT / 2`` for the wait of the load. Behind the data and CIR jobs
of three other channels at 32K and 12 MS/s that wait is about 15,000
samples (Architecture, section 5.4). The bound on the start acts only on
sizes of ``MAX_FFT / 2`` and above, and a window of ``MAX_FFT`` samples that
started beyond the reach of the check is skipped (``gi_win_catch_32k``).

A guard of ``MAX_FFT`` points decided on the P2 symbol (section 3.5)
enables the windows after the P2 window of the deciding frame has closed.
That window started more than ``MAX_FFT`` samples back and is requested,
so the L1 signalling of that frame is not lost (``gi_win_catch_p2_32k``).

4.2 Acquisition
---------------

While the configuration bank has ``CFG_LDATA`` zero, every decoded T2 P1
restarts the frame, and symbols are counted with no end. When windows are
enabled, the frame starts from the last decoded P1 (T2) or the guard-interval
result (DVB-T). A detected P1 holds every window that reaches past its start
until the decode arrives, or until ``gi_widx`` passes the P1 start plus the
decision deadline of section 4.3. A window that ends before the detection
arrives has already been requested. The detection arrives about 4,810
samples after the P1 start for a single path and at most ``D + 6,178``
samples after it for a last path ``D`` samples after the first (section 4.3).
A decode that arrives after the deadline still restarts the frame.
A decoded FEF P1 stops the windows until the next decoded T2 P1.

A 0 dB echo past the reach of the P1 collection (at 16K and 32K) is detected
and decoded as a P1 of its own. A decoded P1 whose start lies less than
``N + N_G`` samples after the start of the last decoded T2 P1 is therefore
taken for its echo and dropped. It neither restarts the frame nor replaces a
decode that waits, in acquisition and at lock alike. ``N`` is the FFT size
from S2 of that T2 P1 and ``N_G`` the guard found by the metric (zero before
it). The rule keeps the frame on the first path, which the window rule of
the tracking unit expects. A FEF P1 and a failed decode are filtered in the
same way but never become the reference. A FEF part can be far shorter
than ``N + N_G`` (``CFG_FEFLEN`` has no lower bound), and a failed decode
can be a false detection just before a T2 P1, so either would otherwise
drop the T2 P1 that follows it (``gi_win_fef_32k``). A T2 frame is longer
than ``N + N_G``, so no P1 after the end of a T2 frame is dropped. A
restart forgets the reference.

The first P1 decoded in an acquisition frame, a T2 P1 or a FEF P1, checks
the P1 that started the frame, because a P1 decided while the ADC still
clipped can lie hundreds of samples late (``loss_return_1k``), and every
window and tracking result of its frame would carry that error. A T2 frame
is 2,048 samples and a whole number of symbols, and the next frame or FEF
part starts where it ends. The next P1 of an unbroken frame therefore starts
on the symbol grid of the previous one, whether it opens a T2 frame or a FEF
part. The check is made when the decode is taken in the window step, with
``d = s - t`` from the new P1 start ``s`` and the start ``t`` of the next
symbol not yet requested. ``bol_gi_p1chk`` adds or subtracts ``N + N_G``
once a cycle, at most 15 times, until ``d`` lies within ``-N_G`` to
``N + 2 N_G``. The P1 is on the grid when ``|d| <= N_G`` or
``|d - (N + N_G)| <= N_G``. ``N_G`` is the guard found by the metric. A
check that passes confirms the timing, and no later P1 is checked until a
restart. The check is made only when the detection of the new P1 is still
held (``p1_det_sidx`` equal to ``p1_dec_sidx``), which bounds ``d`` below by
about ``-(D + 6,178 + N + N_G)`` samples for a last path ``D`` samples after
the first. The 15 steps cover it for ``D`` up to 8,000 samples at every size.

A failed decode in the frame can be a T2 P1 that was not decoded, which
moves the grid of the next P1 by 2,048 samples, or a false detection, which
moves nothing. After one failed decode a P1 that is off the grid is tried
again, with 2,048 subtracted from the reduced distance and up to 15 further
steps, and it passes when either grid holds it. A second failed decode in
the same frame voids the check for that frame. A decoded FEF P1 stops the
windows after its check, and the frame that the next T2 P1 starts is checked
as a new one.

A P1 that fails the check is refuted. Before the frame configuration is
loaded a refuted P1 has two explanations that the check cannot tell apart.
Either the P1 that started the frame was late, or both P1s are right and a
P1 between them was missed. A T2 P1 without a detection moves the grid of
the next one by 2,048 samples, and the P1 of a FEF part that was missed or
failed its decode moves it by the FEF part, whose length is not known in
acquisition. In both cases the later P1 is the better reference, so it
becomes the anchor of the acquisition frame, with no restart and no event.

1. A refuted T2 P1 starts the frame, as every decoded T2 P1 of the
   acquisition does. A refuted FEF P1 stops the windows, and the next
   decoded T2 P1 starts the frame.
2. The window offset and the window base of section 4.3.1 return to zero,
   so the windows of the new frame are placed from its P1 timing, as in the
   first acquisition frame. An offset
   that ``bol_trk`` measured on windows of the refuted anchor would move
   the new frame by the error of that anchor. No window is requested from
   the start of the check until the offset is cleared and the window
   pipeline has run again, at most 38 cycles, which is about one sample.
3. The check stays armed, so the first P1 decoded in the new frame checks
   the new anchor.

The first two refutations since the restart are taken in this way. The
third, and any later one, pulses ``gi_p1_slip``, and ``bol_ctl`` restarts
the channel. The bound
allows a late P1 after a return followed by one missed P1, or two missed FEF
P1s in a row (``fef_miss_acq_1k`` has a FEF part after every frame). Three
refutations mean that the P1 timing does not repeat from frame to frame, for
example under an echo past the guard whose P1 is decided on either path.
Such an acquisition is ended by the restart rather than by
``CTL_TOUT_LOCK``.

The loop results taken on the windows of a late anchor are kept. Every
window of that frame is displaced by the same amount. The CP check of
``bol_trk`` sums bin power, which the displacement does not change, and its
sampling pull-in uses the phase change from one symbol to the next, which it
leaves unchanged. Both see the interference of the next symbol only as added
noise. The fractional step is taken from the guard correlation when the
guard is found, before any window (Tracking, section 3.6.1). An integer offset decided wrongly under
that noise shows as a collapse of the CP correlation once the windows follow
the new anchor, and ``bol_ctl`` declares the loss four symbols with valid CP
products after the next decoded T2 P1 (bol_ctl Acquisition and Lock
Control, section 4). This reasoning has not been measured. No top-level test
has a late first P1 that reaches the check, because the burst-mode rule
discards the first P1 of ``loss_return_1k``, and the re-anchor after a late
P1 is exercised only by ``gi_win_slip``. The tolerance of ``N_G`` covers the
frame-to-frame wander of the P1 timing under an echo inside the guard (about
20 samples at 1K).

In T2 acquisition the windows are placed on the middle grid of section 3.1
rather than on the P1 timing. The P1 timing is the centre of the P1
correlation region, which under a 0 dB pair inside the guard lies anywhere
between the paths and moves by tens of samples from frame to frame, while
the middle grid lies near the midpoint of the paths, which the window rule
of the tracking unit places at ``CTL_WADV``. The frame keeps its start at
the P1, so symbol 0 stays the first P2 symbol, and the grid enters through
the window base ``b`` of section 4.3.1.

1. When the guard is found, ``bol_gi_link`` reduces the distance from the
   frame start of the P1 detection passed with the middle grid (its start
   plus 2,048, section 3.1) to the middle grid modulo ``N + N_G``, one bit a
   cycle over 32 cycles, to within half a period. The link is the negated
   remainder. No frame starts while it is computed.
2. The frame that starts from that P1, from the idle state or as an
   acquisition restart, takes the link as ``b``. A frame from an earlier P1
   is placed from its P1 timing.
3. Once a frame has taken the link, every later decoded T2 P1 that starts a
   frame while an acquisition frame runs moves ``b`` by its distance ``d``
   from the nearest symbol start of that frame, as the first locked frame
   does, so the grid is carried across the P1s and into the first locked
   frame. The carry is taken only when ``|d| < min(N_G / 2, 1,024)``.
4. A P1 with a larger ``|d|``, a P1 further than ``N_G`` from every symbol
   start, and a link or carry that would place the window more than ``N_G``
   from the P1 timing of the frame, place that frame from its P1 timing. A
   re-anchor and a restart clear ``b`` and end the carry.

The bound of rule 3 covers a T2 P1 that was not detected. The frame before
it then counts on, and the next P1 lies 2,048 samples plus its wander from
that frame's symbol grid. The reduction folds this to within ``N_G`` of a
symbol start at every guard of 2K (``-N_G``), at 8K 1/4, at 16K from 1/8 and
at 32K from 1/16, and a carry of it would place every later window of the
acquisition and the first locked frame that far from the grid. The frame
wander of the P1 timing under an echo inside the guard (about 20 samples at
1K) stays inside the bound for a guard of 64 samples or more. A frame with a
shorter guard can then be placed from its P1 timing.

The link is right when no P1 starts between the linked detection and the
middle grid. The carry confirmation of section 3.1 holds the detection of
every P1 that a run crosses, and the metric passes the last detection that
starts before the run's last peak. A linked detection that is never decoded
as a T2 P1 starts no frame, and the windows then stay on the P1 timing.

A T2 frame that starts from the wait after a decoded FEF P1 keeps ``b``
unchanged and takes no distance. A FEF part need not be a whole number of
symbols, and its length is not known in acquisition, so the next T2 P1 has
no place on the old grid (a FEF part of ``7 (N + N_G) + 100`` samples would
move ``b`` by 100 samples). The frame is placed from its P1 timing plus
``b``, and the grid is carried across the FEF part with the wander of the two
P1s. Keeping ``b`` needs no logic, because a frame from the wait starts no
base computation, and the base is expected to keep the windows nearer the
middle of a pair of paths than the P1 timing alone would.

A DVB-T channel starts its acquisition frame at the guard-interval result and
counts symbols with no end until the frame alignment of section 4.5 is
applied. Until then a change of configuration bank does not touch the frame
timing.

4.2.1 Window probe
~~~~~~~~~~~~~~~~~~

Neither the middle grid nor the P1 timing is the midpoint of the first and
last path, and ``bol_trk`` places the window only from an impulse response.
The first window requested in a probed frame is therefore requested first
as a probe when it is a P2 symbol (``k < N_P2``). The probe carries the tag
of the P2 job of that window, with ``JT_STYPE`` PROBE, ``JT_DISC`` clear and
a quarter of the budget (``JT_BUDGET`` shifted right by 2). A pending
discontinuity stays pending for the P2 job. The short budget makes the
scheduler serve the probe, and the impulse-response job that inherits its
tag, ahead of symbol jobs queued a symbol time away. ``bol_trk`` requests
the window offset from the impulse response of the probe and then pulses
``trk_probe_done`` (bol_trk Tracking). The cells of a probe leave no port.

The probed frames are the first T2 frame that starts from the idle state
once windows are enabled, whatever ``CFG_LDATA`` its bank holds, and every
later T2 frame with ``CFG_LDATA`` zero in its bank. A DVB-T frame, a frame
that a gate starts and every other locked frame are never probed.

Once the probe is accepted, no job of the channel is requested and the
symbol counter holds until the wait ends. The wait ends at the first of the
events listed below.

=============================================  ===================================
Event                                          Outcome
=============================================  ===================================
``trk_probe_done`` with ``trk_win_frame``      the P2 job of the same symbol is
equal to the ``JT_FRM`` of the probe           requested
``gi_widx`` more than ``3 MAX_FFT / 2 - 64``   the P2 job of the same symbol is
samples past the window start of the probe     requested
restart or windows disabled                    the wait is abandoned, and the
                                               P2 job is not requested
=============================================  ===================================

A ``trk_probe_done`` of another frame, or one that arrives outside a wait,
is ignored. The window of the P2 job is recomputed after the wait ends, with
the offset then in force. A request that arrives in the wait, up to the
cycle before ``trk_probe_done``, therefore places that job. The P2 job
carries the full budget. The bound is the reach on a window start of
section 4.1, within which the overrun check of ``bol_fft`` still loads the
P2 job. The probe counts as the first job of its frame for the catch-up skip
of section 4.1, and the P2 job after it is never skipped.

A decoded P1 that arrives during the wait does not restart the frame in it.
The decode is held, and the first one held marks the end of the probed
frame. After the wait the P2 job and every later window of the probed frame
that ends before that P1 start are requested in order, and the held decode
is then taken as in section 4.2, so the frame restart, the timing check and
a re-anchor follow it. Windows that reach past the P1 start are held and
dropped with the frame, as for a detection. A failed decode is taken at
once. A second P1 decoded in the same wait replaces the held decode, and the
frame between the two P1s then requests no window. An unanswered probe holds
the windows of its frame until the bound.

The tracking unit drives the ports listed below.

==================  ======  ======  ============================================
Port                Dir     Width   Meaning
==================  ======  ======  ============================================
``trk_win_valid``   in      1       pulse, window offset request (section 4.3.1)
``trk_win_off``     in      16      absolute window offset in samples, signed
``trk_win_frame``   in      8       ``JT_FRM`` of the job measured, with
                                    ``trk_win_valid`` and ``trk_probe_done``
``trk_probe_done``  in      1       pulse, the probe of ``trk_win_frame`` is
                                    done
==================  ======  ======  ============================================

4.3 Flywheel at lock
--------------------

A frame that starts with ``CFG_LDATA`` non-zero in the bank is locked. It
ends after ``N_P2 + L_data`` symbols, where the next P1 is expected at ``e``.
After ``CFG_FEFINT`` locked T2 frames the slot at ``e`` is a FEF slot. The
outcomes at the gate are listed below. The gate accepts a decoded P1 whose
start lies within ``e +- N_G``, whenever its decode arrives, and closes when
``gi_widx`` passes ``e + N_G + 10,240``. Until the decision every window of
the next frame is held. A decode whose P1 starts after ``e + N_G`` is kept for
the gate that follows.

The P1 decision latency, counted from the P1 start at the shortest sample
spacing of 33 cycles, is listed below for the latest trigger. An area trigger
caused by a P1 comes at most 3,075 samples after the start of its last path,
``D`` samples after the first, and a threshold trigger at most 2,589.

===============================================================  ===============
Part                                                             Samples
===============================================================  ===============
detection, area trigger, 3,072 collected after it, scan          ``D + 6,178``
P1 job, finished within its budget                               2,048
decode, 57,999 cycles from the last bin                          1,758
total                                                            ``D + 9,984``
margin against the deadline of 10,240                            ``256 - D``
===============================================================  ===============

A threshold trigger on a single path comes about 1,707 samples after the P1
start, which leaves a margin of 1,624 samples. For an area trigger the
decision can arrive after the gate has closed once the last path lies more
than 256 samples after the first. The deadline is not raised to cover it.

A decode that arrives after its gate has closed, for a P1 that started
inside the gate, finds the slot already counted as a miss (T2 slot) and the
frame restarted at ``e + 2,048``. It is held until the next gate, where its
P1 start lies before the gate, and is then dropped with no action.

At a slower sample rate the same cycles span fewer samples. When a missed
gate closes, the first held window of a 1K symbol started
``8,192 + CTL_WADV`` samples earlier, well within the reach of the overrun
check of ``bol_fft`` (``2 MAX_FFT - 64`` samples) in the 8K builds.

=========================================  ===================================================
P1 outcome inside the gate                 Action
=========================================  ===================================================
decoded T2 P1 of the locked size           frame restarts from this P1
decoded FEF P1                             ``gi_ev_fef``, no windows until the T2 gate at
                                           P1 + ``CFG_FEFLEN``
decoded P1 of another size, failed decode  no action until the gate closes
gate closes, T2 slot                       ``gi_ev_p1_miss``, frame starts at ``e + 2,048``,
                                           held windows released
gate closes, FEF slot                      ``gi_ev_p1_miss`` and ``gi_ev_fef``, no windows until
                                           the T2 gate at ``e + CFG_FEFLEN``
gate closes, FEF phase not confirmed       ``gi_ev_p1_miss``, no windows until the next decoded
                                           T2 P1, from which a frame starts (section 4.6)
=========================================  ===================================================

A DVB-T locked frame restarts at every symbol whose frame position
(section 4.5) is 0, which is every ``L_data`` symbols.

The FEF phase rule of section 4.6 replaces the two outcomes of a closing gate
while the phase is not confirmed and ``CFG_FEFINT`` of the frame is non-zero.

4.3.1 Window base
~~~~~~~~~~~~~~~~~

A locked frame starts at its own P1, but its windows keep the place that
the frame before gave them. The P1 timing moves by tens of samples from
frame to frame with the signal level and the path structure while the
channel stays where it was, and the tracking unit measures a move only from
the windows of the new frame. The unit therefore holds a
window base ``b``, which section 4.1 subtracts from the offset, and moves
it by the distance ``d`` of each taken P1 from the start that the old grid
gives it. The cases are listed below.

==============================================  ===================================
Frame start or gate outcome                     ``d``
==============================================  ===================================
T2 or FEF P1 taken by a gate at ``e``           P1 start less ``e``
first locked frame, from an acquisition P1      P1 start less the nearest symbol
                                                start of the acquisition frame,
                                                within ``min(N_G / 2, 1,024)``
T2 acquisition frame from the P1 that the       none, ``b`` set to the link
guard-interval grid is linked to (section 4.2)
later T2 acquisition frame, grid linked         P1 start less the nearest symbol
                                                start of the acquisition frame,
                                                within ``min(N_G / 2, 1,024)``
T2 acquisition frame after a decoded FEF P1     none, ``b`` unchanged
T2 acquisition frame, grid not linked           none, ``b`` unchanged
gate closes (``e + 2,048``)                     0, ``b`` unchanged
frame from the wait for a T2 P1 (section 4.6)   none, ``b`` unchanged
acquisition frame, DVB-T                        none, ``b`` unchanged
==============================================  ===================================

For a frame started from an acquisition P1 ``d`` is reduced as in the
timing check of section 4.2, by ``N + N_G`` once a cycle and at most 15
times, until it lies within ``N_G`` of a symbol start. A P1 that lies
further than ``N_G`` from every symbol start of the acquisition frame, or
whose ``|d|`` is at least ``min(N_G / 2, 1,024)``, sets ``b`` to the offset
once the grid is linked, which places the frame from its P1 timing, and
leaves ``b`` unchanged otherwise. The bound holds for the first locked frame
too, because a T2 P1 missed in the last acquisition frame moves the P1 that
starts it by 2,048 samples on the acquisition grid, as in section 4.2.

The new base ``b + d`` is taken when the window stays within ``N_G`` of the
P1 timing of the new frame, ``|offset - b - d| <= N_G``. Otherwise ``b`` is
set to the offset, and the windows of the frame are placed from its P1
timing as in acquisition. A window that far from the P1 timing cannot hold
a channel of span up to ``N_G`` in the guard around that timing. It arises
when the tracking unit has read a channel move beyond half an
impulse-response job as its alias (bol_trk Tracking, section 3.8), so the
P1 is taken and the tracking unit measures the channel afresh from it.

The tracking requests and ``JT_WOFF`` keep the offset without the base. A
request computed from a symbol of the previous frame therefore moves the
window by the move that it measured when ``b + d`` is taken. When ``b`` is
set to the offset, such a request measured a window that the new frame no
longer uses, so it is discarded. ``G_CIR_WOFF`` is taken from ``JT_WOFF``
and gives the offset as well. The status gives the window's place against
the frame's own P1 timing, ``offset - b``.

The base is computed in at most 20 cycles after the frame start or the FEF
P1, from the offset held at that start, and no window is requested until it
has passed the window pipeline. A restart and a re-anchor of section 4.2
clear the base and end a computation in progress, which then writes
nothing. The offset is not changed while the base is computed. The rules
for a request (``trk_win_valid``, with ``trk_win_frame`` the ``JT_FRM`` of
the job it was measured from) are listed below.

=========================================  ======================================
Request                                    Outcome
=========================================  ======================================
arrives while the base is computed         held, then taken as below, a later
                                           request replacing a held one
``trk_win_frame`` before the frame that    discarded
started with ``b`` set to the offset
``trk_win_frame`` before the frame that    discarded
a re-anchor placed (section 4.2)
any other                                  replaces the offset at the second
                                           clock edge after the pulse
restart or re-anchor                       a held request is discarded
=========================================  ======================================

The frame placed by a re-anchor is the frame that the refuted T2 P1
started, or the frame that the next decoded T2 P1 starts after a refuted
FEF P1. The frame comparison is made modulo 256 and stops 64 frames after
the frame that set ``b`` or the re-anchor, when no job of an earlier frame
can still be in flight.

4.4 Scattered-pilot phase
-------------------------

The classifier places the DVB-T scattered pilots by ``l mod 4``, ``l`` being
the ``JT_SYM`` field of the symbol. The acquisition frame starts at an
arbitrary symbol, so ``bol_gi_spphase`` finds the phase from the boosted
pilots before TPS is decoded, and ``bol_gi_win`` adds it to its symbol count.

For every DVB-T data symbol of the channel that leaves the transform while
the frame is not aligned, the detector forms four sums of the bin power
``re^2 + im^2`` over the active carriers ``k``, one for each class
``c = (k / 3) mod 4`` of the carriers with ``k mod 3 = 0``. Each sum is
divided by the sum of the same class in the previous symbol of the channel
that the detector took. The symbol votes for phase ``v = (c_max - l) mod 4``,
``c_max`` being the class with the largest ratio, when that ratio is at
least 5/4 of every other ratio.

The ratio is used because the channel weights the classes unequally. An
echo of delay ``tau`` gives ``|H_k|^2`` a period of ``N / tau`` carriers,
which is close to the 12-carrier period of the classes for a 0 dB echo at
about ``N / 12`` samples (682 at 8K, 170 at 2K), inside the guard. Raw sums
then let a data class beat the pilot class in some symbols, and four votes
in a row may never come. The channel and the continual pilots are the same
in both symbols of a ratio, so they cancel, and the pilot class stands at
about 16/9 against 1 for the two classes that hold data in both symbols.

The ratios are unsigned U6.10, formed by a 16-step restoring division of
each of the four classes in parallel, and saturate at 64 or for a previous
sum of 0. The decision takes about 20 cycles after the last bin of the
symbol. The comparison is made with shifts and adds. The first symbol after
a restart, or after the detector was disabled, has no previous symbol and
votes on its raw sums. When the transform drops a symbol, the one before it
stays the reference. It serves unless it lies a multiple of four symbols
back, and then the ratios have no margin. A symbol whose largest ratio has
no such margin casts no vote, and neither it nor a dropped symbol breaks a
sequence.

Four votes in a row for one phase ``v`` form a decision. ``bol_gi_win`` adds
``v`` to the symbol index of the next symbol it requests, marks that job
with ``JT_DISC``, and from then on the detector counts only symbols that
leave after it. A decision of 0 changes nothing. A decision that is not 0
after an earlier one means the earlier one was wrong. It is applied in the
same way, and the symbols between the two were estimated with pilots at the
wrong carriers. Their cells leave on both ports with those tags and must be
ignored by the TPS decoder, which can tell them by the ``JT_DISC`` flag of
the symbol that follows. At least four symbols pass between two decisions.
``gi_sp_ok`` goes high with a decision of 0, which confirms the count, and
low with any other decision and at a restart. ``bol_ctl`` holds the channel
in its window step until it is high. Every DVB-T job requested while it is
low carries ``JT_NOPHASE``, and the equalizer keeps those symbols out of its
noise estimate and its MER table (equalizer specification, sections 3.5 and
3.8). The flag does not reach TUSER. The TPS cells of those symbols leave on
the L1 port with the tags of every other symbol (interface specification,
section 3.2). The detector stops once the frame is
aligned, because a frame position of 0 gives ``l mod 4`` directly
(``L_data`` is a multiple of 4 in DVB-T).

The phase is found with the fourth windowed DVB-T symbol when every symbol
votes. Under a 0 dB echo inside the guard, the last run of
``make test TEST='gi_spphase_echo'`` found it with the fourth or fifth
symbol at 8K and the fourth to seventh at 2K.

4.5 DVB-T frame alignment
-------------------------

Firmware decodes the TPS cells of the L1 port and names one symbol by the
frame and symbol fields of its tag, together with the position of that
symbol in the DVB-T frame (0 to ``L_data - 1``). It writes all three to
``C_TALIGN`` in one write. The write does not depend on the time at which it
lands. ``bol_gi_win`` takes it at the next symbol that it has not requested
yet, and applies it as follows.

1. The distance ``d`` from the named symbol to the next symbol is
   ``s - SYM`` (modulo 4,096) when ``FRM`` is the frame in progress, and
   ``(s - s_0) + (e_prev - SYM)`` when ``FRM`` is the frame before it. Here
   ``s`` is the index of the next symbol, ``s_0`` the index of the first
   symbol of the frame in progress (0, or the position at which a partial
   frame started), and ``e_prev`` the index that would have followed the
   last symbol of the previous frame. A write that names any other frame, or
   a symbol numbered before the last correction of the pilot phase, is
   ignored and sets the refused bit of the status word.
2. The position of the next symbol is ``(POS + d) mod L_data``, with
   ``L_data`` from the configuration bank in force. It is computed by a
   14-step restoring remainder while no job is outstanding, and no window is
   requested in those cycles. A write that arrives while ``CFG_LDATA`` of
   the bank in force is 0 waits until a bank with a non-zero value is in
   force.
3. From then on the position steps with every requested or skipped symbol
   and wraps at ``L_data``. The next symbol whose position is 0 starts a
   frame, which is locked (``CFG_LDATA`` non-zero), and every later symbol of
   position 0 starts another.

A write that lands after the symbol it meant to align has been requested, or
a write that names a symbol of the previous frame, is therefore applied at
the next symbol of position 0, at most one frame later.

A second write replaces the position. A write that agrees with the position
in force changes nothing. One that disagrees, whether it moves the position
forwards or backwards, ends the frame in progress at the next symbol. Unless
the new position of that symbol is 0, it starts a partial frame, which steps
the frame counter, carries ``JT_DISC`` on its first job, numbers its symbols
by their positions and is not locked. Its first job therefore waits for an
empty channel-estimator delay (bol_chest Channel Estimator and Data Delay,
section 3.6). The next symbol of position 0 starts a complete locked frame. A partial frame gives no ``gi_frame_start`` pulse, so
a committed configuration is loaded, and ``bol_ctl`` declares lock, only at
the start of a complete frame. Its start raises ``gi_part_start`` for one
cycle, in which ``gi_part_frm`` (the frame counter) already holds the number
of the partial frame, and ``bol_cell`` drops the data cells of that frame
(cell mapper specification, section 3.7). A frame therefore never holds more than
``L_data`` symbols, and no frame and symbol pair leaves twice.

When the new position of the next symbol is 0, no partial frame starts. That
symbol starts a complete locked frame as usual and carries ``JT_DISC``,
because the frame in progress has left only its symbols up to the write. The
flag reaches the cells of that symbol and raises ``EV_DISCONT`` (interface
specification, section 3.2.1).

A frame start at position 0 is decided before the frame's first window is
requested. A write whose SEQ change is at the input of ``bol_gi_win`` in the
cycle of that decision, or later but before the window, still applies to the
frame's first symbol, because the remainder runs before any window request.
The frame start has then been given already (``gi_frame_start``, and any
committed configuration loads), so a write that moves that symbol off
position 0 leaves a locked frame with no symbol ahead of the partial frame.
A write whose SEQ change comes one cycle earlier holds the decision off, and
the partial frame starts with no frame start. ``gi_align`` covers both
cycles of the first case. The frame and symbol
fields name a symbol only while the frame counter and the symbol count have
not wrapped since, which holds for any write made within 255 frames and
4,095 symbols of the named symbol.

A correction of the pilot phase moves the symbol count, so a distance
counted across it would be wrong. ``bol_gi_win`` keeps the frame and symbol
fields of the first job after the last correction that was not 0, and
refuses a write that names an earlier symbol. The job of a correction
reaches the L1 port at least four symbols after the correction is made, so
firmware cannot see it when it writes. The refused bit tells it to name a
later symbol.

A restart clears the alignment. A request that is still waiting at a
restart, for example for a non-zero ``CFG_LDATA``, is dropped and sets the
refused bit, because its frame and symbol fields count symbols of the timing
that the restart abandoned. In T2, ``C_TALIGN`` has no effect.

4.6 FEF phase
-------------

With ``CFG_FEFINT`` non-zero the flywheel must know which gate is a FEF slot.
It starts from the count of decoded T2 P1s since the last FEF P1 of the
acquisition (architecture, section 4.2). That count can be one low, and with
no FEF P1 in the acquisition it is only a guess. ``gi_fef_ok`` tells whether
the phase is confirmed. It rises in two cases and falls only at a restart.

1. A gate takes a decoded FEF P1 whose start lies within ``e +- N_G`` of the
   gate, the same test as for a T2 P1. The gate then sets the count to zero,
   so every later slot is placed from a FEF part that was seen where the
   flywheel expected a P1.
2. The first locked frame after acquisition starts from the first decoded T2
   P1 after the last decoded FEF P1 of the acquisition, that T2 P1 starts
   ``CFG_FEFLEN`` after the FEF P1 within ``N_G`` of the loaded
   configuration, and the gate of the frame takes a decoded T2 P1. The FEF
   part then ended where the configuration places it, no T2 P1 was missed
   after it (the count is exactly one), and the gate shows the frame length.
   The count stands at one when the frame starts and at two after the gate,
   as the flywheel expects. With ``CFG_FEFINT`` 1 the gate of that frame is
   a FEF slot, and the first case confirms the phase there.

Without this second case the phase of a signal whose configuration loads
after the acquisition FEF P1 would wait for the first FEF slot of the
flywheel, ``CFG_FEFINT`` frames later, and lock would miss the three-frame
target. The second case applies only when the configuration loads at the
first T2 frame after the FEF part. When it loads later, the count of T2 P1s
since the FEF P1 is not checked against the frame length, and the phase
waits for a gate to take a FEF P1. A FEF P1 that a gate drops
because it lies outside, or one decoded in acquisition whose T2 P1 does not
follow at ``CFG_FEFLEN``, leaves ``gi_fef_ok`` low. The flywheel can be out
of step with the frames in both cases, and a phase learned from such a P1
would place the FEF slots wrongly from then on.

Until the phase is confirmed, a gate of a frame with non-zero ``CFG_FEFINT``
that closes with no decision releases no window, whichever slot the count
gives. It pulses ``gi_ev_p1_miss`` with no ``gi_frame_start``, marks the next
job with ``JT_DISC``, and the frame timing waits for the next decoded T2 P1,
as after a FEF P1 in acquisition. A frame starts from that P1 and its gate
follows as usual. The slot can be a FEF part, and its samples must never be
windowed as P2 or data symbols. When it was a T2 slot instead, the frame is
lost, which costs nothing because ``bol_ctl`` does not declare lock before
the phase is confirmed. A decoded FEF P1 that arrives while the frame timing
waits changes nothing. Once ``gi_fef_ok`` is high the outcomes of the table in
section 4.3 apply unchanged.

5 Status
========

The fields of ``gi_stat`` are listed below.

==========  ================================================================
Bits        Field
==========  ================================================================
11:0        quality ``q`` of the peak that declared the guard
12          DVB-T frame aligned (section 4.5)
13          last ``C_TALIGN`` request refused
15:14       last scattered-pilot phase decision (section 4.4)
18:16       hypothesis found
19          guard found
20          current frame locked
23:21       frame state (0 idle, 1 start, 2 run, 3 gate, 4 wait for T2 P1)
31:24       frame counter
43:32       symbol counter
59:44       window place against the frame's P1 timing, ``offset - b``
            (section 4.3.1), saturated to 16 bits
63:60       ``log2(N)`` of the guard found
==========  ================================================================

6 Tests
=======

The tests are registered in ``dv/unit/gi/tests.txt``. Every testbench has a
cycle watchdog. ``dv/checkers/gi_chk.sv`` is bound to ``bol_gi`` in the ring
and metric tests and checks the sample rate, the write priority, the read
latency, the write index, the job hold and the pulse widths, that no
transform read is granted while ``trk_rot_wait`` is high or in the cycle of
``gi_found_valid`` and the next (P1 reads excepted), and, bound to
``bol_gi_rot``, one carrier step per restart and the reach of a rotated
distance. Its checker of
``bol_gi_metric_p2`` asserts one decision on the P2 guard a search, on an
active hypothesis and only after the tail, an idle decision where it is
not enabled, and that no active hypothesis has a filter length other than
its guard while the decision holds it.
``dv/checkers/gi_win_chk.sv`` is bound to ``bol_gi_win`` in the ``gi_win``
tests and checks that a gate closed without the FEF phase releases no window
and leaves the frame timing waiting with no job, that ``gi_fef_ok`` rises
only when a gate takes a FEF P1, or a T2 P1 after an acquisition FEF P1 that
placed the frame (section 4.6), and falls only at a restart, and that
``gi_p1_slip`` is a single pulse that never comes once the P1 timing is
confirmed, that a re-anchor never comes with a slip or once the timing is
confirmed and clears the window offset, that the window base changes only
when a base computation ends and is cleared by a restart and a re-anchor, that
no job is requested while the check runs, the offset is cleared or the base
is computed, that a window is skipped only when it starts before the
offset load floor or before the first job of a frame started from the idle
state, that a probe is requested only in a T2 acquisition frame or the
first frame from the idle state and without ``JT_DISC``, that no job is
requested and no frame starts in its wait, and that the job after it is the
P2 job of the same symbol unless a restart or the idle state comes first. ``dv/checkers/gi_p1chk_chk.sv`` is
bound to ``bol_gi_p1chk`` in the same tests and checks that every check ends
in exactly one of a pass, a re-anchor and a slip, that the first two
refutations since a restart re-anchor and every later one is a slip, and
that a restart clears the count.
``dv/checkers/gi_align_chk.sv`` is bound to ``bol_gi_align`` in ``gi_align``
and checks that the symbol count holds while the position is computed, that
a computation starts only with no job outstanding, that the position
stays below the frame length, that a partial frame is started only from
an aligned position other than 0, and that a cut onto position 0 starts no
partial frame.

The testbenches on the shared window harness answer every probe 400 cycles
after it is taken unless the test answers it itself, check that the job
after a probe is the P2 job of the same symbol, and count the probes against
the T2 acquisition frames. ``gi_win_slip`` leaves its probes unanswered, and
their wait ends at the bound or at the next frame start. The tests are
listed below.

=================================  ==========================================================
Test                               Content
=================================  ==========================================================
``gi_ring``                        40,000 samples at 33 to 40 cycles, random transform reads
                                   against a reference model of the ring contents, metric
                                   reads with four hypotheses, reset in mid-traffic with a
                                   read request in the first cycle after it
``gi_ring_verilator``              the same in Verilator (random initial state)
``gi_ring_rot``                    random transform reads, one in eight of a P1 job, against a
                                   bit-exact model of the rotation of section 2.3 and within
                                   3 LSB of a floating-point rotation: no grant during a wait
                                   of 150 cycles, a step of +0.37 carrier at 8K with the step
                                   index inside the read range, a restart, a step of -0.5
                                   carrier at 1K with the index ahead of every read, and a
                                   step at 32K just ahead of the writes
``gi_ring_random_init``            the same from a random initial state of ``bol_gi``
``gi_win``                         ``bol_gi_win`` with a job port ready two cycles in three:
                                   two acquisition frames (a window held by a detected P1),
                                   lock with the bank latched per frame, T2 slot with a
                                   decoded P1, FEF slot with a decoded FEF P1, missed P1 in a
                                   T2 slot with held windows, P1 of another size, missed P1
                                   in a FEF slot, offsets set twice to the same value and
                                   then changed, reset with a decode in the first cycle after
                                   it. Every tag field is checked.
``gi_win_verilator``               the same in Verilator (random initial state)
``gi_win_random_init``             the same from a random initial state of ``bol_gi_win``
``gi_win_fef``                     ``bol_gi_win`` with FEF parts of 20,000 samples after every
                                   second T2 frame and no FEF P1 in acquisition: the FEF P1
                                   of the first gate missed (no window in the FEF part, one
                                   miss, no FEF event), a FEF P1 decoded outside a gate (phase
                                   still unconfirmed), the frame restarted from the next T2
                                   P1, the FEF P1 taken by a gate (phase confirmed), then a
                                   missed FEF P1 ridden through to the T2 gate
``gi_win_fef_verilator``           the same in Verilator
``gi_win_fef_s2``                  ``bol_gi_win`` with 1K frames (guard 64, two P2 and five
                                   data symbols) and FEF parts of 8,940 samples after every
                                   second frame, whose P1 has S2 1111: the T2 P1 after the
                                   acquisition FEF P1 starts a frame, and the locked gates
                                   take the T2 P1s 8,940 and 18,604 samples after a FEF P1
                                   with no miss, and a T2 P1 3,000 samples after a failed
                                   decode with S2 1111
``gi_win_hold``                    ``bol_gi_win`` on an 8K build with locked 1K frames and the
                                   job port held for 17 symbol times from the middle of a
                                   symbol: every window requested in order with no
                                   ``JT_DISC``; then windows enabled from a reference whose
                                   first three windows ended more than ``MAX_FFT`` samples
                                   before: those skipped, the fourth (ended 300 samples short
                                   of ``MAX_FFT``, started 724 samples beyond it) requested
                                   with ``JT_DISC``
``gi_win_catch_32k``               ``bol_gi_win`` on a 32K build with 32K frames (guard 256),
                                   windows enabled when window 1 of the frame from the
                                   reference ended 40 samples short of ``MAX_FFT`` before:
                                   windows 0 and 1 skipped, window 2 requested with
                                   ``JT_DISC``, and every job taken with its window start
                                   within ``2 MAX_FFT - 64`` samples of the write index
``gi_win_catch_p2_32k``            ``bol_gi_win`` on a 32K build with acquisition 32K frames
                                   (guard 4,096), windows enabled 8,000 samples after the P2
                                   window of the frame from the reference closed: the P2
                                   window requested with ``JT_DISC`` and the data windows
                                   after it, every job taken with its window start within
                                   ``2 MAX_FFT - 64`` samples of the write index
``gi_win_catch_late_32k``          ``bol_gi_win`` on a 32K build with 32K frames (guard 256,
                                   one P2), windows enabled 4,096 samples after the P2 window
                                   of the reference frame closed (its start 36,864 samples
                                   back): the P2 requested with ``JT_DISC`` and every window
                                   after it, as after a return of the signal
``gi_win_fef_32k``                 ``bol_gi_win`` with 32K frames (guard 256, one P2 and two
                                   data symbols) and FEF parts of 8,940 samples: the T2 P1
                                   after the acquisition FEF P1 starts a frame, the locked
                                   gate takes the T2 P1 8,940 samples after a FEF P1 taken by
                                   the gate before, and a T2 P1 3,000 samples after a failed
                                   decode, with no miss
``gi_base_order``                  ``bol_gi_base`` at 1K (guard 64): a P1 10 samples from the
                                   grid with offsets of 90 (base set to the offset) and 30
                                   (base 10), the offset changed in each cycle 0 to 8 of the
                                   computation with the same base every time, and a restart
                                   or re-anchor in each cycle 0 to 8 leaving the base at 0
``gi_base_epoch``                  ``bol_gi_base`` at 1K (guard 64): a request of the previous
                                   frame landing in cycles 0 to 36 after a frame start that
                                   sets the base to the offset (discarded, window at the P1
                                   timing), then a request of the new frame (taken), the same
                                   request after a start that takes ``b + d`` (taken), and a
                                   request 294 frames after a reset (taken across the wrap)
``gi_win_slip``                    ``bol_gi_win`` in T2 acquisition with P1s detected 4,810 and
                                   decoded 6,656 samples after their start: the next P1 on the
                                   grid (timing confirmed, a later one 300 samples off not
                                   checked), a first P1 487 samples late with a tracking
                                   offset of -300 (re-anchored on the next P1 with the offset
                                   cleared, the first job after it at offset 0, and the P1
                                   after it confirming the new grid), a next P1 100 samples
                                   early (within the guard), a next P1 on the grid moved 2,048
                                   samples by a failed decode (passes), one 600 samples off
                                   both grids (re-anchor), a late first P1 with a failed
                                   decode in its frame (re-anchor), a late first P1 followed
                                   by a FEF P1 (re-anchor at the FEF P1, the frame after the
                                   FEF part confirmed), a FEF P1 on the grid (timing
                                   confirmed), a T2 P1 after a 40,000-sample FEF part whose P1
                                   is missed (re-anchor, confirmed by the next T2 P1), two
                                   5,000-sample FEF parts missed in a row (two re-anchors,
                                   confirmed by the next FEF P1), a P1 timing that moves by
                                   700 samples at every frame (two re-anchors, a slip at the
                                   third); with ``CFG_FEFINT`` 2 and ``CFG_FEFLEN`` 5,000
                                   loaded after an acquisition FEF P1, the phase confirmed at
                                   the first gate when the T2 P1 lies ``CFG_FEFLEN`` after
                                   the FEF P1, and not confirmed when it lies 500 samples off
``gi_win_slip_verilator``          the same in Verilator
``gi_win_p1``                      ``bol_gi_win`` at 33 cycles a sample with P1 detections
                                   4,790 samples and decodes 6,656 samples after the P1
                                   start: two acquisition frames whose last window is held
                                   by the detection and dropped by the decode, five locked
                                   1K frames (guard 128, one P2 and two data symbols) with
                                   P1 on time, 40 late and 60 early, all accepted with the
                                   windows kept on the grid of the first locked frame, then
                                   a missed P1 whose gate closes at ``e + N_G + 10,240``
``gi_win_p1_verilator``            the same in Verilator
``gi_win_lock``                    ``bol_gi_win`` at 1K, guard 64, ``CTL_WADV`` 32, with P1s
                                   detected 4,790 and decoded 6,657 samples after their
                                   start and a tracking model setting offsets: the first
                                   locked frame from a P1 30 samples early on the acquisition
                                   grid, P1s stepping by +35, -37, +36 and 0 samples, a
                                   channel move of 50 samples followed by the offset and by
                                   the next P1, all with the windows on the grid continued
                                   from the acquisition; a move of 60 more read folded (offset
                                   -25) and the next P1 taken, with windows from its timing;
                                   a missed P1 and a P1 20 samples early after it, windows
                                   kept
``gi_win_lock_verilator``          the same in Verilator (full suite)
``gi_win_acqgrid``                 ``bol_gi_win`` at 1K, guard 64, ``CTL_WADV`` 32, with P1s
                                   detected 4,790 and decoded 6,657 samples after their
                                   start: the guard found with its middle grid 20 samples
                                   after the P1 timing of the last detection, two
                                   acquisition frames and four locked ones with P1s stepping
                                   by -30, +25, -10, +24 and -18 samples, every window on
                                   the grid and the status giving its place against each
                                   frame's P1 timing
``gi_win_acqmiss_2k``              ``bol_gi_win`` at 2K 1/8 with the middle grid 20 samples
                                   before the P1 timing of the first frame: the P1 of the
                                   fourth frame not detected, so the fifth lies
                                   ``2,048 + 30`` samples off the grid of the third, which
                                   is within ``N_G`` once reduced; every window of the first
                                   ``N_P2 + L_data`` symbols of five frames within ``N_G / 4``
                                   of the true grid or of its frame's P1 timing
``gi_win_acqmiss_16k``             the same at 16K 1/4
``gi_win_acqmiss_lock_2k``         ``gi_win_acqmiss_2k`` with the configuration loaded before
                                   the decode after the missed P1, which then starts the
                                   first locked frame
``gi_win_acqmiss_fef_1k``          ``bol_gi_win`` at 1K 1/8 with a FEF part of
                                   ``7 (N + N_G) + 100`` samples after the second frame and
                                   the next T2 frame started from the wait, windows checked
                                   as in ``gi_win_acqmiss_2k``
``gi_win_probe``                   ``bol_gi_win`` at 1K, guard 64, ``CTL_WADV`` 32: the first
                                   acquisition frame probed at symbol 0 with a quarter of the
                                   budget and without the pending ``JT_DISC``, no job for
                                   3,000 cycles, then a request of offset 5 one cycle before
                                   ``trk_probe_done`` and symbol 0 at offset 5 with
                                   ``JT_DISC``; an answer naming another frame ignored and a
                                   request in the wait taken by symbol 0; an answer before
                                   the probe is taken ignored and the unanswered probe's
                                   symbol 0 requested 1 to 4 samples past the bound with the
                                   offset in force; two locked frames with no probe; a
                                   restart in the wait, the job never requested and the next
                                   frame probed; a T2 P1 decoded in an unanswered wait, the
                                   frame kept until symbol 0 and the three later windows
                                   before that P1 are requested; a request of the frame
                                   before a re-anchor discarded; the first frame from the
                                   idle state probed with a locked bank and its gated frame
                                   not; a DVB-T frame with no probe
``gi_win_probe_verilator``         the same in Verilator (full suite)
``gi_second_p1_in_gate``           ``gi_win_p1`` with every P1 detected and decoded a second
                                   time 144 samples later (a 0 dB echo 16 samples past the
                                   guard); jobs and misses as without the echo (full suite)
``gi_align``                       ``bol_gi_win`` in DVB-T with a job port ready two cycles
                                   in three: acquisition frame from the guard result, a
                                   pilot phase of 3 (symbol index moved by four, ``JT_DISC``),
                                   a decision of 0 (``JT_NOPHASE`` set on every job before
                                   it, clear on the jobs after it), an alignment written while ``CFG_LDATA`` is 0 and applied
                                   once it is 12, a late write naming a symbol of the
                                   previous frame, a write that moves the position by 5, a
                                   write naming an older frame (refused), moves by -5 and by 7
                                   (partial frame numbered by position, not locked, no
                                   frame start pulse, one ``part_start`` pulse naming
                                   its frame), a move that gives the next symbol
                                   position 0 (new frame with ``JT_DISC`` on its first
                                   job, no partial frame), writes whose SEQ change is at
                                   the input in the cycle of a frame start at the old
                                   position 0 and one cycle later (a frame start with
                                   no job, then the partial frame from that symbol with
                                   ``JT_DISC``), a restart, a write waiting for ``CFG_LDATA`` across a
                                   restart (refused, no lock), a write naming a symbol three
                                   symbols before a phase correction of 2 and landing two
                                   symbols after it (refused, no lock), then one naming a
                                   later symbol (aligned). Every job after an alignment is
                                   checked for its position, frame, lock and type, and no
                                   frame and symbol pair may leave twice nor a locked frame
                                   exceed ``L_data`` symbols.
``gi_align_verilator``             the same in Verilator (random initial state)
``gi_spphase``                     ``bol_gi_spphase`` on 2K DVB-T symbols with pilots boosted
                                   by 4/3 and a noise term: phase 2 found after four symbols
                                   with a symbol of another channel in between, no vote
                                   before ``JT_DISC`` after a correction, phase 0 decisions
                                   after it, a later slip of 1 corrected, no decision without
                                   boosted pilots or while disabled
``gi_spphase_verilator``           the same in Verilator (random initial state)
``gi_spphase_echo``                ``bol_gi_spphase`` on symbols with boosted scattered and
                                   continual pilots through a 0 dB echo, 8K with the echo at
                                   682 samples and 2K at 170, echo phases 0, 90, 180 and 270
                                   degrees, noise-free QPSK data once and Gaussian data at
                                   25 dB SNR three times: the right phase within eight
                                   symbols in every case
``gi_spphase_echo_verilator``      the same in Verilator
``gi_metric_*``                    NumPy stimulus, every period evaluation (hypothesis,
                                   ``q``, peak index, ``L``, ``rho``) and the result compared
                                   with the bit-exact model ``dv/unit/gi/gi_metric_model.py``,
                                   every full ``gi_corr`` beat whose sample index is a
                                   multiple of 97 (best-lag sum and energy), and the middle
                                   grid with its P1 detection; from the design's run state,
                                   every taken carry that is a hit counted at its own
                                   position with the misses cleared, and every ignored peak
                                   leaving the hits and misses as they were
=================================  ==========================================================

The metric cases are listed below with the figures measured by the last run
of ``make test TEST='gi_metric_*'``. The run rule of section 3.1 needs 13
evaluated periods at least, so every case runs 16 to 30 periods of its
longest hypothesis.

========================  ==============================================  ============================
Case                      Signal and hypotheses                           Result
========================  ==============================================  ============================
``dvbt_awgn``             1K, 1/8, 15 dB, seven hypotheses of 1K and 2K   1K 1/8 found, q 0.969
``dvbt_2k_low_snr``       2K, 1/32, 3 dB, six hypotheses                  2K 1/32 found, q 0.719
``dvbt_echo_adapt``       1K, 1/4, 0.9 echo at 200 samples                ``L`` shrinks 256 to 96,
                                                                          1K 1/4 found, q 0.797
``t2_confirm``            1K, 1/4, 12 dB, S2 gives 1K, 2K hypotheses      only 1K hypotheses run,
                          listed                                          1K 1/4 found, q 0.942
``t2_echo_inside``        1K, 1/8, 25 dB, 0 dB echo at 120 samples,       1K 1/8 found with ``L``
                          the seven guards of 1K                          128, q 0.652
``dvbt_echo_inside``      1K, 1/8, 25 dB, 0 dB echo at 120 samples, six   ``L`` shrinks 128 to 96,
                          guards of 1K and 2K 1/8                         1K 1/8 found, q 0.637
``t2_echo_inside_2k``     2K, 1/8, 25 dB, 0 dB echo at 248 samples,       2K 1/8 found, q 0.577
                          the seven guards of 2K
``t2_p1_carry``           1K, 1/8, 20 dB, a 2,048-sample burst after      carry confirmed, 1K 1/8
                          the eighth symbol, detected 4,810 samples       found, q 0.768
                          after its start, the seven guards of 1K
``t2_p1_undetected``      as ``t2_p1_carry`` with no detection            carry ends its run, ``L``
                                                                          shrinks 128 to 112, 1K 1/8
                                                                          found, q 0.842
``t2_echo_248_2k_seed1``  as ``t2_echo_inside_2k``, seed 1                2K 1/8 found, q 0.624
``t2_echo_248_2k_seed4``  as ``t2_echo_inside_2k``, seed 4                2K 1/8 found, q 0.509
``t2_echo_248_2k_seed5``  as ``t2_echo_inside_2k``, seed 5                2K 1/8 found, q 0.587
``t2_echo_248_2k_seed6``  as ``t2_echo_inside_2k``, seed 6                fails, no guard found in 24
                                                                          periods
``t2_echo_248_2k_seed8``  as ``t2_echo_inside_2k``, seed 8                2K 1/8 found, q 0.579
``t2_fef_carry_1k``       1K, 1/16, 40 dB, ``N_P2`` 2 and seven symbols   1K 1/16 found in the second
                          a frame, a burst before every frame and a       T2 frame of the first whole
                          FEF part of 7,812 samples (a burst, then        pair, at stimulus sample
                          noise at the level of the symbols) after        37,039, q 1.000
                          every two frames, each burst detected 4,810
                          samples after its start, one hypothesis,
                          threshold 0x800, ``CTL_GIAVG`` 4, 140 periods,
                          middle grid within one sample of a true
                          symbol start
``t2_link_8k``            8K, 1/4, 30 dB, a burst before every eight      8K 1/4 found on the last
                          symbols from the eighth, each detected 4,810    symbol before a P1 that is
                          samples after its start, one hypothesis, 16     detected before the hit is
                          periods; the middle grid within one sample of   evaluated, grid linked to
                          a true symbol start and within ``N_G / 8`` of   the P1 before it
                          the symbol grid of the linked P1
``t2_fef_lead_1k``        as ``t2_fef_carry_1k``, seed 4, the search      1K 1/16 found in T2 frame 2
                          starting 3,269 samples before the first FEF     (bound 2), at stimulus sample
                          part                                            37,645, q 1.000
``t2_frames_16k``         16K, 1/4, 30 dB, a burst before every six       16K 1/4 found across two
                          symbols from the third, each detected 4,810     confirmed carries, q 0.884,
                          samples after its start, the seven guards of    offset +0.039
                          16K, 24 periods
``t2_frames_32k``         32K, 1/8, as ``t2_frames_16k``, six guards of   32K 1/8 found, q 0.853,
                          32K, 20 periods                                 offset +0.008
``t2_frames_16k_p60``     as ``t2_frames_16k``, sampled 60 ppm slow       16K 1/4 found, q 0.880,
                                                                          offset -0.844 (sent -0.983)
``t2_frames_16k_m60``     as ``t2_frames_16k``, sampled 60 ppm fast       16K 1/4 found, q 0.881,
                                                                          offset +0.852 (sent +0.983)
``t2_frames_32k_p60``     as ``t2_frames_32k``, sampled 60 ppm slow       32K 1/8 found, q 0.854,
                                                                          offset -1.836 (sent -1.966)
``t2_frames_32k_m60``     as ``t2_frames_32k``, sampled 60 ppm fast       32K 1/8 found, q 0.849,
                                                                          offset +1.828 (sent +1.966)
``t2_frames_32k_p50``     as ``t2_frames_32k``, seed 13, sampled 50 ppm   32K 1/8 found, q 0.733,
                          slow                                            offset -1.602 (sent -1.638)
========================  ==============================================  ============================

The five ``t2_echo_248_2k_seed*`` cases are the seeds among 1 to 8 for which
the rule without the P1 confirmation found 19/128. The stimulus holds no P1,
so every carry in them waits and then ends its run. In seed 6 the peak of
the true guard wanders over more than the tolerance, and no run of twelve
hits forms within the 24 periods that the testbench memory of 65,536
samples allowed when they were written. Seed 8 failed in the same way while
a run was counted in periods. The same case at 8K needs more than
65,536 samples for the thirteen periods of section 3.1 and is not a unit
case.

The testbench now holds 1,048,576 samples and a list of P1 detections. The
``t2_frames_*`` cases build the ring for the largest hypothesis, shorten the
gap between samples to fit the longer stimulus, and carry P1 bursts at the
frame length of ``t2_mer_noiseless_32k``. Before the carry precedence of
section 3.1 both found no guard, in the design and in the model. They run in
the full suite only.

The ``_p60``, ``_m60`` and ``_p50`` cases sample the same signal at ``k (1 +
e)`` through a windowed sinc of 64 taps, a receiver clock slow by ``e`` for
a positive figure, and move the P1 starts with it. Each must find the guard
of its 0 ppm case, give the lag nearest to ``-N e`` and an offset within 0.2
samples of it, and match the model at every evaluation. The offsets and
``q`` are those of the last run of each case. The quality error against
float is taken at the lag of each peak. Without the lags section 3.4
gives no guard at 60 ppm at 16K and 32K, which was not run.

``t2_fef_carry_1k`` puts a FEF part after every two T2 frames. The search
starts in the frame before the first FEF part, so a FEF part ends every run
and a run must cross the P1 inside a pair of frames. Its bursts have the
power of the symbols. In this signal the P1 puts the first symbol of the
second frame of the first pair just past a period end, and the carry lies
on the last sample of a period, on the rising edge of the true peak.
Counted in periods, the run met that symbol again one period later and
ended after three misses, and the design found the guard in the fourth T2
frame, at stimulus sample 64,166. ``python3 dv/unit/gi/run_metric.py --case
t2_fef_carry_1k --fef LEN`` runs the case with a FEF part of ``LEN``
samples. The design matched the model with FEF parts of 7,708, 8,084,
8,244, 8,284, 8,564 and 8,780 samples, run once each.

``t2_fef_lead_1k`` starts the search 3,269 samples before the first FEF
part, as the configuration load starts it in the top-level test
``gi_fef_carry_1k``, and fails when the guard is found after the second T2
frame. The evaluations of the FEF part pull ``rho`` below the threshold,
and with ``CTL_GIAVG`` 4 it is still below at the first symbols of the next
frame. Under the rule that shrank ``L`` on a low ``rho`` alone, each of
those high peaks cleared the sums and lost the next period too, and the
shortened filter put the carried peak at the other end of its plateau,
outside the carry window of ``N_G / 4``. The design and the model of that
rule found the guard of this signal in T2 frame 6.

``python3 dv/unit/gi/fef_sweep.py`` runs the model on the signal of this
case for seeds 1 to 10 and FEF parts of 7,700 to 8,788 samples in steps of
32, 350 signals in all, and gives the T2 frame in which the guard is found.
The results are listed below. The first column is the rule of section 3.1.
The other two come from the models of earlier rules on the same signals,
each run before the next change. The middle one shrank ``L`` on a low
``rho`` alone and had a carry window of ``N_G / 4``, and the last one also
counted the run in periods.

=====================  ==============  ====================  ==================
Guard found            Section 3.1     Low ``rho`` alone     Counted in periods
=====================  ==============  ====================  ==================
frame 2 (first pair)   344             320                   313
frame 4                6               18                    19
frame 6                0               5                     6
frame 8                0               2                     2
frame 10               0               0                     3
not in 140 periods     0               5                     7
=====================  ==============  ====================  ==================

The six late finds that remain were not looked into. They are listed with
the weaknesses of the known issues (section 4).

The burst of ``t2_p1_carry`` and ``t2_p1_undetected`` stands in for P1 and
is random QPSK. The detection is moved off every period end by a few samples,
because the design and the model order a detection and an evaluation of the
same sample differently. The metric is not tested with eight hypotheses at
the full elementary rate. A real P1 waveform reaches the metric only in the top-level tests,
and no test has a detection that arrives after the wait.

The decision on the P2 guard of section 3.5 is tested by the ``t2_p2_*``
cases (full suite). Each lists the seven T2 guards of 16K or the six of 32K,
places a burst before every second symbol from the second, detects it 4,810
and decodes it 6,656 samples after its start, and runs five periods of the
longest hypothesis at 25 dB SNR. The burst has the power of the symbols,
unlike that of the older cases. Every segment quality and the decision are
compared with the model, the decision must come at the end of the guard
sent past the first P1 that qualifies, and any guard found other than the
one sent fails the case as a false decision. In the echo cases the decoded
P1 start lies half the delay late, where the P1 detector places a 0 dB pair
(bol_p1 P1 Detector and Decoder, section 2.3), and in the ``_p60`` and
``_m60`` cases the offset of the guard found must lie within 0.2 samples of
the copy, as for the run. The results of the last run of each case are
listed below (``python3 dv/unit/gi/run_metric.py --case NAME``).

``<G>`` stands for the guard sent in samples, and qualities are given in
units of 1.

============================  ===================================  ==============================================================
Case                          Signal                               Result
============================  ===================================  ==============================================================
``t2_p2_16k_g<G>``            16K, each of the seven guards        found at every guard, segments inside the guard 0.996 to
                                                                   0.997, past it 0.052 at most (tail 0.185 with 1/128 sent)
``t2_p2_32k_g<G>``            32K, each of the six guards          found at every guard, segments inside the guard 0.996 to
                                                                   0.997, past it 0.049 at most (tail 0.181 with 1/128 sent)
``t2_p2_16k_g2048_p60``       16K 1/8, 60 ppm slow                 found, segments 0.991 to 0.998 and 0.035 at most past it,
                                                                   offset -0.852 (sent -0.983)
``t2_p2_16k_g2048_m60``       16K 1/8, 60 ppm fast                 found, segments 0.988 to 0.998 and 0.018 at most past it,
                                                                   offset +0.852 (sent +0.983)
``t2_p2_32k_g4096_p60``       32K 1/8, 60 ppm slow                 found, segments 0.992 to 0.997 and 0.000 past it, offset
                                                                   -1.836 (sent -1.966)
``t2_p2_32k_g4096_m60``       32K 1/8, 60 ppm fast                 found, segments 0.981 to 1.000 and 0.004 at most past it,
                                                                   offset +1.836 (sent +1.966)
``t2_p2_32k_g4096_echo256``   32K 1/8, 0 dB echo at 256 samples    found: 0.762 for the first segment (timing between the paths),
                                                                   0.954 for 1/8, 0.064 for 19/128, tail 0.062
``t2_p2_16k_g2048_echo128``   16K 1/8, 0 dB echo at 128 samples    found: 0.713 for the first segment, 0.952 for 1/8, 0.101 for
                                                                   19/128, 0.000 for 1/4
``t2_p2_32k_g4096_echo1024``  32K 1/8, 0 dB echo at 1,024 samples  refused: 19/256 at 0.997, then 0.833 for 1/8 (below 7/8) and
                                                                   0.297 for 19/128
``t2_p2_16k_g2048_echo512``   16K 1/8, 0 dB echo at 512 samples    refused: 19/256 at 0.997, then 0.854 for 1/8 and 0.362 for
                                                                   19/128
``t2_p2_32k_g4096_echo3000``  32K 1/8, 0 dB echo at 3,000 samples  refused: 0.452 to 0.997 inside, 0.555 for 1/8, 0.497 for
                                                                   19/128, tail 0.522
============================  ===================================  ==============================================================

``gi_p2_sweep`` (``dv/unit/gi/p2_sweep.py``) runs the floating-point form of
the rule in the float receiver on the same stimulus, for every T2 guard of
both sizes over six seeds each on AWGN at 0 and plus and minus 60 ppm and
with a 0 dB echo at a quarter, a half and nine tenths of the guard, and
fails on any false decision. It checks the rule, not the design.

The last run (``python3 dv/unit/gi/p2_sweep.py --seeds 6``) made 468
decisions and no false one. On AWGN at 0 and plus and minus 60 ppm it found
the guard sent in all 234 stimuli. With the echo it found the guard sent in
every stimulus of 1/128 at both sizes and in those of 1/32 at a quarter and
a half of the guard, and it refused all others, which the run then decides.

