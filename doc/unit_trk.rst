==========================
bol_trk Tracking
==========================

1 Function
==========

``bol_trk`` watches the unload bus for the data symbols of its channel and
works from the continual pilots (CPs). It checks the integer carrier offset
against the CP power pattern, measures the symbol-to-symbol common phase
(CPE) and the timing slope from the CP products with the previous symbol, and
closes a frequency-locked loop and a sampling loop onto the derotator and the
Farrow accumulator. ``trk_cpe`` is the running sum of the CPE steps since the
last restart, so the phase rotation between two symbols' observations is the
difference of their ``trk_cpe`` values plus ``2 pi k D / N`` for a window move
of ``D`` samples. From the impulse-response jobs of ``bol_chest`` the unit
finds the first and last path and requests an absolute window offset, also
for the window probe that opens each T2 acquisition frame, whose decision
it reports on ``trk_probe_done``.

2 Ports
=======

The ports are listed below.

=====================  ======  ======  ================================================
Port                   Dir     Width   Meaning
=====================  ======  ======  ================================================
``ch_id``              in      2       channel of this instance
``ctl_vec``            in      1024    loop gains, ``CTL_CPRNG``, ``CTL_CPDIST``,
                                       ``CTL_CPCOL``, ``CTL_P1SP``, ``CTL_NOMT``,
                                       ``CTL_WADV``
``cfg_banks``          in      768     ``CFG_KTOT``, ``CFG_LOG2``, ``CFG_DX``,
                                       ``CFG_P2DX`` of the symbol's bank
``ctl_restart``        in      1       clears loops, CPE sum, CP sweep and history
``ctl_gen``            in      2       beats of another generation are ignored
``ctl_cp_en``          in      1       CP check runs and may correct
``ctl_trk_en``         in      1       loop integrators update, window requests
``ctl_trk_freeze``     in      1       loops, CP correction and window requests held
``gi_corr``            in      157     guard correlation beat of ``bol_gi`` at the
                                       sample's best lag, section 3.6.1
``gi_found_valid``     in      1       pulse, ``bol_gi`` found the guard
``gi_found_log2``      in      4       FFT size of the guard found, log2
``gi_found_len``       in      13      length of the guard found, samples, held
                                       until a restart for the probe bound (3.8)
``ring_widx``          in      32      next sample index written to the ring
``tbl_*``              in/out          snoops ``TBL_CFLAG`` and ``TBL_PN`` writes,
                                       never acks
``fo_*``               in              unload bus
``trk_frq``            out     48      carrier correction, LSB of the 48-bit word
``trk_tim``            out     48      Farrow step correction, LSB of Q4.44
``trk_cp_valid``       out     1       pulse, a CP sweep finished
``trk_cp_ok``          out     1       the best offset stands out, with the pulse
``trk_cp_off``         out     8       best integer offset in carriers, signed
``trk_cpe_valid``      out     1       pulse, a symbol's CPE is ready
``trk_cpe``            out     16      CPE sum, 2 pi = 2^16
``trk_cpe_tag``        out     184     job tag of that symbol
``trk_win_valid``      out     1       pulse, a window offset request
``trk_win_off``        out     16      absolute window offset in samples, signed
``trk_win_frame``      out     8       ``JT_FRM`` of the job the request was measured
                                       from, and of the probe with ``trk_probe_done``
``trk_probe_done``     out     1       pulse, a window probe is decided, section 3.8
``trk_rot_wait``       out     1       level, the step at the guard found is being
                                       formed, section 3.6.1
``trk_rot_valid``      out     1       pulse, the step at the guard found is made
``trk_rot_sidx``       out     32      step index, first ring sample derotated with
                                       the new word
``trk_rot_step``       out     16      fractional step, one carrier = 2^16, signed
``trk_rot_log2``       out     4       FFT size of the step, log2
``trk_collapse``       out     1       level, CP correlation collapsed
``trk_col_valid``      out     1       pulse, a symbol result with valid CP products
``trk_stat``           out     64      status word, section 6
=====================  ======  ======  ================================================

3 Algorithm and Pipeline
========================

3.1 Beats and CP positions
--------------------------

A beat is taken when ``fo_valid`` is high and the tag names this channel,
``KIND_DATA`` and the current generation, for P2, data, FC, DVB-T and probe
symbols. A probe (``STYPE_PROBE``) is the first P2 window of a T2
acquisition frame, transformed once for its impulse response before the
same window is requested again as the P2 symbol (section 3.8).
During T2 acquisition the first symbol that reaches the unit starts after
the P1 offset took effect in the derotator, because earlier windows are not
issued (Bolero-DEMOD Architecture, section 4.2). The CP check and the first
pair of products therefore never mix samples of two offsets, and an integer
result is never the P1 offset seen a second time.
Bins arrive with labels ``-R`` to ``K_total - 1 + R`` with
``R = CTL_CPRNG`` (limited to 64).

The tracking pilots of a symbol depend on its type (Bolero-DEMOD
Architecture, section 11.9). A DVB-T symbol, and a T2 data symbol whose bank
has a non-zero ``CFG_LDATA``, uses the continual-pilot list of its
configuration bank. A T2 data symbol of a bank with ``CFG_LDATA`` zero is an
acquisition window that runs on past the P2 symbols before the pilot pattern
is known, so it has no pilot set. It gives no products and takes no part in
the CP check, and the symbols before and after it form no pair across it. A
P2 symbol has no continual pilots, and a probe is treated as a P2 symbol.
The integer check of a P2 symbol takes every P2 pilot
(``k mod CFG_P2DX = 0``), and its products take those with
``k mod 32 < CFG_P2DX``, about one in every 32 carriers, so that their count stays within the CP memory of section 3.3 at every size. A
frame-closing symbol has none. The shared carrier
classifier is not used, because it reports a scattered or P2 pilot in place of
a CP that falls on one, so its CP set changes from symbol to symbol, while the
products and the CP memory need the fixed set.

The unit keeps its own copy of the two lists of ``TBL_CPL``, two
``bol_ram_sp`` of ``2^(MAX_FFT_LOG2 - 5)`` by 16 bits, written from every
``TBL_CPL`` write on the bus. The list is walked at label ``k + R`` with the
pointer of the classifier (section 8.3 of the architecture). Entry 0 of the
bank's list is read when the first beat enters stage s0, so it is at the RAM
output when that beat reaches s1, where its label ``-R + R = 0`` is compared.
A continual pilot at carrier 0 is therefore found, also when the symbol
follows the one before with no idle cycle. The pointer advances in the cycle
in which the label reaches the entry. Each list has a written bit, cleared by
reset and set by a write of its entry 0, and a list whose bit is clear reads
as empty. The P2 positions come from a counter of label ``k + R`` modulo
``CFG_P2DX``, which starts at 0 with the
label. A 129-bit shift register then holds the pilot bits of labels ``k + R``
down to ``k - R`` for the beat in stage s3, and the product bit of label ``k``
also requires ``k mod 32 < CFG_P2DX`` in a P2 symbol.

Because the P2 positions repeat every ``CFG_P2DX`` carriers, the integer
check of a T2 acquisition is unambiguous only for ``R <= floor((CFG_P2DX - 1)
/ 2)``, and firmware sets ``CTL_CPRNG`` within that bound (2 at a P2 spacing
of 6, 1 at 3). The residual left by P1 is below one carrier at every size. The frame pilot signs are a 128 by 32-bit
copy of ``TBL_PN``, read once per symbol, and a sign change between two
symbols adds pi to the CPE step (DVB-T symbols have no frame sign).

3.2 CP integer check
--------------------

For candidate offset ``d`` the metric is the sum of the bin power
``(re^2 + im^2) / 2^16`` over the labels ``p + d`` of every CP ``p``. Sixteen
candidates are accumulated per symbol, so a sweep of ``2R + 1`` candidates
takes ``ceil((2R + 1) / 16)`` symbols (9 at ``R = 64``). At the end of a
symbol the sixteen sums and the symbol's total power are shifted so that the
total fits 18 bits, and the candidates are compared one every three cycles by
cross products (``m_d E_best`` against ``m_best E_d``), which compares
metrics normalized to their own symbol's power without a divide. The best and
second best are kept over the sweep. ``trk_cp_ok`` requires the best to
exceed the second best by a margin, 9/8 on continual pilots and 33/32 when a
symbol of the sweep used P2 pilots. A symbol with no pilot set neither adds
to a sweep nor ends one.

A probe takes part in the check as a P2 symbol. The P2 job that follows its
probe, which is the next data job of the channel, with ``STYPE_P2`` and the
probe's ``JT_FRM`` and ``JT_SYM``, holds the same bins, and it is left out of
the check when the probe took part. It then neither adds to a sweep nor
ends one, so a failed probe sweep is counted once by ``bol_ctl``. When the
probe took no part (``ctl_cp_en`` low, or within the four symbols after a
correction), that P2 job is checked as any other.

The P2 margin is lower because the P2 pilots carry 1.24 times the data power,
against 1.78 for the continual pilots. With the fractional residual of 0.42
carriers that P1 leaves at 32K, the expected ratio of the best candidate to
its neighbour is about 1.06 on P2 pilots, so a margin of 9/8 would refuse
every sweep. At a residual of zero the ratio is 1.24, and 33/32 still lies
well below it. The candidates next to the best are kept as
well, and the one with the larger normalized metric gives the side of the
fractional residual (the lean) to the pull-in of section 3.6. The lean is
unknown when either neighbour lies outside the range or the two are equal. When the result is ok, non-zero, ``ctl_cp_en``
is high and the loops are not frozen, ``offset * CTL_P1SP >> (log2 N - 10)``
is added to the frequency integrator, the CP history is dropped and the next
sweep starts after four symbols. After the step at the guard found
(section 3.6.1) the symbols checked were rotated by that step, and the
result is applied as it is.

3.3 CP products
---------------

Each CP value is written to one of two CP memories (``bol_ram_sp``,
``2^(MAX_FFT_LOG2 - 5)`` by 32 bits, alternating by symbol) while the previous
symbol's value of the same CP is read from the other, so the two never share a
port. ``Z = Y conj(Y_prev)`` is rounded to 22 bits after a shift of 10 and
derotated by ``exp(-j k W)``, where ``W`` (2 pi = 2^32 per carrier) is the
window move ``(D - D_prev) 2^(32 - log2 N)`` plus the slope predicted from
the last consecutive symbol. The angle comes from a quarter-wave table of
4,096 steps a turn. The derotated products give:

* ``S``, their sum;
* the slope sum ``C``: each product times the conjugate of the sum of the
  previous block of ``CTL_CPDIST`` carriers (block sums shifted by 4 and
  saturated to 18 bits), so ``arg C`` is the slope over ``CTL_CPDIST``
  carriers;
* the sum and the count of CP carrier indices;
* the slope distance: for every product, the count of products in the
  previous block times the distance from the product to the CP centroid of
  that block, summed, and the sum of those counts;
* the CP power ``sum(|Y|^2 + |Y_prev|^2) / 2^11``.

Each product enters ``C`` weighted by the sum of the previous block, so
``arg C`` spans the mean of those distances weighted by the block counts,
which is the quotient ``D`` of the two slope-distance sums. ``D`` equals
``CTL_CPDIST`` only for evenly spread pilots in whole blocks. On the P2
product subset at 1K the last block holds 3 of 27 products and ``D`` is 243
carriers, and on the continual pilots of the project table at 1K it is 318.
The counts and the positions within the block are exact integers, so the
sums carry no rounding.

A probe takes part in the integer check as a P2 symbol but gives no
products. It writes nothing to the CP memories, does not switch them, and
does not become the previous symbol, so the P2 symbol of the same window
that follows pairs with the symbol before the probe exactly as it would
without it. That P2 symbol gives products, a CPE step and pairs as any P2
symbol, whether or not it took part in the integer check.

The products need a previous symbol of the same ``K_total`` and FFT size
since the last restart or integer correction, whose pilots are of the same
kind (P2 positions or a list). The first data symbol after the P2 symbols,
a frame-closing symbol and the first P2 symbol after a data or closing symbol
therefore have no products. Their CPE step holds only the window move, the
loops do not update, and the CP memory starts the new set. Two DVB-T symbols of different banks
do form products, because the DVB-T set depends on the FFT size only.

3.4 Symbol estimates
--------------------

After the last beat a sequencer with one serial CORDIC (18 iterations), one
serial divider and one serial 16 by 48-bit multiplier computes, in 250
cycles, or 320 on a symbol that makes a step of the sampling pull-in (400 at
most, asserted):

* the slope distance ``D`` in Q16, divided while the CORDIC runs;
* the residual slope ``e = arg(C) / D``;
* the centroid ``c`` of the CP indices;
* the CPE step ``phi = arg(S) + c P`` (plus pi on a sign change), where
  ``P`` is the predicted drift contained in ``W``;
* the phase step at carrier 0, ``phi0 = arg(S) - e c`` (plus pi on a sign
  change);
* the correlation ``rho = |S| / (CP power)``, U0.8;
* the total slope ``W + e`` and the drift ``W + e - window move``, which is the
  prediction for the next symbol when the two symbols are consecutive (the
  prediction is limited to about 100 ppm);
* the phase step at the band centre ``theta = phi0 + kc (W + e)``,
  ``kc = (K_total - 1) / 2``, which is the carrier frequency error free of
  the timing slope.

``trk_cpe`` refers window moves to carrier 0, as ``bol_chest`` rotates by
``2 pi k D / N``, and the drift to the CP centroid. A step referred to
carrier 0 would carry the slope noise multiplied by ``c``, which at 1K with
a short ``CTL_CPDIST`` is about 0.6 rad rms at 25 dB. Referred to the
centroid, the step is only the noise of ``arg(S)``, and the drift left by
the closed sampling loop adds ``(k - c)`` times that drift at carrier ``k``.

A symbol without valid products gives the step ``-2 pi kc D / N``, where
``D`` is its window offset less that of the symbol before it in the same
generation (zero for the first symbol after a restart or reset). A window
move turns the bins about the band centre, and ``bol_chest`` turns an
observation about carrier 0, so this step keeps the two in agreement when a
move lands on a symbol without products. Without it the frame-closing
pilots of a 1K frame reach the data symbols before them 92 degrees off after
a move of -9 samples. ``trk_cpe_valid`` then pulses with the new sum and the
symbol's tag. A probe makes no step and no estimate. The sequencer only
pulses ``trk_cpe_valid`` with the probe's tag and the sum unchanged, so
``bol_chest`` receives a result for every data job, and the status word,
the loops and ``trk_col_valid`` are left alone. With ``CTL_CPDIST`` near
255 the slope over one block stays unambiguous up to about 64 samples of drift a
symbol at 32K, far beyond the 1.88 samples of 50 ppm. The cycle counts
are the longest sequencer runs that ``tb_trk`` prints, in
``trk_est_32k_50ppm`` and ``trk_timpull_1k_p50``.

3.5 Loops
---------

Both loops are proportional-integral on a per-symbol error, updated only for
consecutive symbols with valid products while ``ctl_trk_en`` is high and
``ctl_trk_freeze`` low. The frequency error is
``e_f = theta * CTL_P1SP >> (log2 N - 10) / 2^16`` (carrier spacings times the
spacing word, the guard-interval factor ``N / (N + N_G)`` left in the gain),
and the timing error is ``e_t = -(drift / 16) * CTL_NOMT / 2^28`` (the
relative rate error times the nominal step).

::

    I_f <- I_f + (e_f >>> CTL_FLL_KI)        trk_frq = sat48(I_f + (e_f >>> CTL_FLL_KP))
    I_t <- I_t + (e_t >>> CTL_SCO_KI)        trk_tim = sat48(I_t + (e_t >>> CTL_SCO_KP))

The integrators are 48 bits. A positive ``trk_frq`` removes a positive
frequency offset and a positive ``trk_tim`` lengthens the Farrow step.

Both outputs are 48 bits wide, the width of the accumulators they steer, so
an integer correction from the CP check (8.9 kHz at 1K) and a 50 ppm sampling
offset pass without saturation.

3.6 Fractional pull-in
----------------------

The P1 fractional offset is measured in P1 spacings, which are ``N / 1024``
carriers of the symbol. An error of 0.013 spacings, as seen at 25 dB, is
0.42 carriers at 32K, and the loop gains of section 3.5 take hundreds of
symbols to remove it. The unit therefore removes the fractional residual in
one step before the P2 cells are used. The step is normally made from the
guard correlation when the guard is found, before the first window, and
``bol_gi`` rotates the ring samples written before it (section 3.6.1). The
pair pull-in described here is used where that step was not made, because no
guard correlation beat had been taken by the guard found or the loops were
frozen then. At 1K to 8K it also refines that step once, under the bound
given in section 3.6.1. P2 symbols transformed before a pair pull-in keep
the residual. These are the P2 symbols of the frame in which windows start, which the ring
still holds (Bolero-DEMOD Architecture, section 7).

A CP result that is ok and zero, taken while ``ctl_cp_en`` is high and the
loops are not frozen, arms the pull-in. An integer correction arms it as
well, and the first pair of symbols with products after that correction is
skipped, because it can straddle the frequency step. Once the step at the
guard found was made, both arm only the refinement of section 3.6.1, and
at 16K and 32K the step is taken from the guard correlation instead when
one was measured by the CP result (section 3.6.1). The pull-in is taken on
the next symbol that is consecutive to its predecessor, has valid products,
has ``rho`` of at least ``CTL_CPCOL``, is windowed at the same offset
(``JT_WOFF``) as its predecessor and is live as defined below. Its CPE
step ``phi`` is scaled to one step over ``N`` samples,

::

    phi_c = (phi * floor(2^(16 + log2 N) / (N + N_G))) >>> 16
    I_f   <- I_f + (phi_c * (CTL_P1SP >> (log2 N - 10)) >>> 16)

with ``N_G`` from ``JT_GI`` of the symbol, and the proportional term is
cleared. The CPE step is used rather than the band-centre phase ``theta``,
because ``theta`` carries the noise of the measured slope times the distance
from the CP centroid to the band centre (232 carriers at 32K), and that noise
is large with a short ``CTL_CPDIST``. The step at the centroid carries the
true drift times that distance instead, 0.08 rad (0.012 carriers) at 32K and
50 ppm, which the FLL removes.

A window move of ``d`` samples between the two symbols turns every bin by
``2 pi k' d / N``, with ``k'`` counted from the centre carrier. The products
are derotated by the move about carrier 0, which leaves ``phi`` off by
``2 pi d (K - 1) / (2 N)``. The FLL is not affected, because the band-centre
phase ``theta`` adds the slope back at the centre. At 2K a move of -6 samples
turns ``phi`` by 0.496 of a turn. In ``dvbt_loss_2k`` the acquisition after
the return moved its windows by -6 samples on the first symbol after
``EV_L1_READY``, where the last pull-in armed in WINDOWS was still waiting,
and that pull-in stepped the carrier word from 2.001 to 2.479 carriers. The
residual of about half a carrier turns the CPE by nearly pi a symbol, which
the FLL cannot resolve, so the channel stayed locked with unusable cells.
The pull-in therefore passes over a pair with a window move, as
``trk_pull_move_2k`` checks.

A pair is live when the window start (``JT_WSTART``) of its first symbol is
at or after ``ring_widx + 64`` as read when the last integer correction was
added. The margin covers the derotator, channel filter and Farrow delay
to the ring. Only live pairs update the loops of section 3.5 and are taken
by the pull-in, and every pair is live before the first integer correction
after a restart. The step at the guard found sets no such index, because
``bol_gi`` rotates the older samples of every window by that step, so their
pairs measure the residual after it. The first windows of an acquisition are P2 symbols that the
ring held before the CP check, so after a correction their pairs still show
the offset that it removed. In ``cp_step_half_1k`` the CP check corrected
by one carrier from a residual of +0.50, the pull-in took a pair of these
symbols, measured the old residual and left the carrier word at +10.578
against +10.5 carriers. The FLL then stayed 0.08 carriers off, because its
integral gain pulls in only a few thousandths of a carrier in a frame.

The divide and the multiply add about 50 cycles to the sequencer on that
symbol only. ``ctl_trk_en`` is not needed, so the pull-in is made in WINDOWS,
where ``bol_ctl`` holds the channel until the CP result. It is made once for
every arming, and ``ctl_restart`` disarms it.

The pull-in and the integer correction both clear the slope prediction. The
slope of a pair measured before a frequency step carries the old offset. In
``t2_awgn_32k``, at 0.42 carriers and a ``CTL_CPDIST`` of 16, the first pair
gave a drift at the 100 ppm limit of the prediction. Kept, it derotated the
following pairs so far that ``rho`` stayed below ``CTL_CPCOL`` for four
symbols and the channel restarted.

The correlation condition passes over the first pair after a restart at high
drift. That pair has no slope prediction, and at 32K and 50 ppm its products
turn by about 10 rad across the band, so their sum can fall in a side lobe and
its argument is off by up to pi.

The CPE step of a pair is unambiguous for a residual within
``N / (2 (N + N_G))`` carriers, 0.44 carriers at a guard of 1/8 and 0.40 at
1/4. A residual between that limit and half a carrier gives the alias of its
step, one period of ``N / (N + N_G)`` carriers away and on the other side.

Where the guard correlation of section 3.6.1 was measured by the CP result
but the step was not made at the guard found (at 1K to 8K), it settles the
alias. It is measured in every acquisition whose guard search takes a beat,
T2 or DVB-T. In DVB-T the hypotheses of another FFT size find no
correlation at their lag and pass no beat. Its angle ``a`` is the
residual modulo one carrier, and an integer correction drops out modulo one
carrier, so of the two candidates ``phi_c`` and ``phi_c -/+ N / (N + N_G)``
(toward zero) the one whose fraction lies nearer ``a`` is taken. The
candidates differ there by ``N_G / (N + N_G)`` carriers, 0.11 at a guard of
1/8 but only 0.0078 at 1/128, where the error of ``a`` at 5 dB (about 0.003
carriers) would pick the side. The second candidate is therefore taken only
when ``|phi_c|`` is a quarter carrier or more and the fraction of the second
candidate lies nearer ``a`` by at least 1/64 carrier (2^10). At 1/128 the
first candidate is then always kept. At 1/32 the margin is about half the
spacing of the fractions (0.030 carriers), and at 1/16 and longer guards it
is less than that. A limit on ``|phi_c|`` of
``N / (N + N_G) - 1/2`` was not used, because near half a carrier the pair
is biased by far more than the error of ``a``. In ``trk_pull_half_gi_1k``
(1K, guard 1/8, +0.50 carriers) the pair gave -0.298 carriers for an alias
at -0.389, which that limit (0.389) would have rejected and so stepped one
carrier wrong. The chosen value is then
replaced by the nearest value whose fraction equals ``a``, unless the two
differ by 1/8 carrier or more. Near half a carrier the pair is far noisier
than the guard correlation, because every carrier shares its power with its
neighbour (the pair of ``cp_step_half_1k`` was 0.038 carriers off), while
the guard correlation is not affected.

Without a guard correlation the lean of the CP check settles it. When the scaled step is a quarter carrier or more
(``|phi_c| >= 2^14``) and lies on the other side of a known lean, it is
moved by one period toward the lean before it is applied. Below a quarter
carrier the lean is not used, because there it is decided by a small
difference of the neighbouring metrics. At 1K on P2 pilots the lean and even
the best candidate are close to random near half a carrier, where the pilot
bins exceed the others by about a tenth. With the live-pair rule and the lean
alone, the lean of ``cp_step_half_1k`` was unknown, and the step of the live
pair took the wrong alias (+0.43 against -0.50 carriers).

3.6.1 Step from the guard correlation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fractional residual is removed when the guard is found, at every FFT
size, from the angle of the guard-interval correlation
``sum r[n] conj(r[n - L])`` that ``bol_gi`` forms for every guard
hypothesis during the guard search, and ``bol_gi`` rotates the samples that
the ring holds from before the step as they are read for a transform
(bol_gi Guard Interval, section 2.3). Windows start from the last decoded
P1, so the first windows are the P2 symbols of that frame, which the ring
holds from before any step and which the L1 decoder reads first. A step
from a pair of P2 symbols (section 3.6) or from the CP result comes after
those symbols have been transformed, and they keep the whole P1 fraction
error (with the step made after the CP check, those symbols reached 20.8 to
21.1 dB of noiseless MER in ``t2_mer_noiseless_4k`` and 15.2 to 15.4 dB in
``t2_mer_noiseless_8k``). The step at the guard found
precedes every window, and with the rotation every window reaches the
transform as if its samples had been derotated with the corrected word. The
rotation was chosen over holding those symbols back, because they are the
P2 symbols of the frame in which windows start, and holding them back
would move the first L1 decode by a frame.

The lags ``L`` run from ``N - 2`` to ``N + 2`` at 16K and 32K and are ``N``
at 1K to 8K (bol_gi Guard Interval, section 3.4). ``gi_corr`` carries, for
every sample and hypothesis, the sum at the lag whose magnitude is largest
for that sample, with the window energy at lag ``N``. At a residual of ``f``
carriers the sum at lag ``N + d`` turns by ``2 pi f (N + d) / N``, so its
angle gives ``f`` within half a carrier, whatever the channel, with an
error of ``f d / N`` carriers (0.00003 at 32K). At 50 ppm the copy lies
1.64 samples off lag ``N`` at 32K, where the lag-``N`` sum keeps a
normalized correlation of 0.22 and never passes the gate below. The guard
search starts after the P1 offset has taken effect, so it measures the same
residual as the CP check.

The unit accumulates the beats of ``gi_corr`` from a restart. A beat is
taken when its window is full, its sample index lies at least ``N + N_G``
samples of its own hypothesis (``CTL_GIHYP``) after the first beat, and the
magnitude of its sum reaches a quarter of the window energy (a normalized
correlation of about 1/2), which only windows inside a guard reach. The
magnitude is ``max(h, 7/8 h + 1/2 l)`` of the larger and smaller part, as in
the guard metric, so the gate does not depend on the angle of the residual.
The skip removes sums whose delayed sample was derotated with the word of P1
search. Every hypothesis of the T2 size shares the lags, so all of them are
summed. The sums are taken with a shift of 4 into 56-bit accumulators, which
stop growing once either reaches a quarter of its range. The result is
normalized below 2^30 for the CORDIC of section 3.4.

When ``gi_found_valid`` pulses, a beat has been taken and
``ctl_trk_freeze`` is low, the angle ``a`` (one carrier = 2^16) is formed
with the CORDIC and the step is made at once:

::

    I_f <- I_f + ((a >>> 1) * (CTL_P1SP >> (log2 N - 10)) >>> 15)

with ``N`` and ``N_G`` of the guard found. The proportional term and the
slope prediction are cleared, and the sampling pull-in of section 3.9 is
armed. The step is then reported to ``bol_gi`` with the ports listed below,
once for every restart.

==================  ==================================================================
Port                Value
==================  ==================================================================
``trk_rot_wait``    high from the cycle after ``gi_found_valid`` until the step
                    is made, at most 400 cycles (asserted), low otherwise
``trk_rot_valid``   one-cycle pulse in the cycle after the step is added
``trk_rot_sidx``    ``ring_widx + 64`` when the step is added
``trk_rot_step``    the step applied, ``a`` with its lowest bit cleared
``trk_rot_log2``    ``log2 N`` of the guard found
==================  ==================================================================

``bol_gi`` grants no transform read while ``trk_rot_wait`` is high, so no
window is read before its rotation is known. The step index is the first
ring sample derotated with the new word, within the bound of 64 samples that
section 3.6 gives for the derotator, channel filter and Farrow delay. The
samples between the first one that the new word reaches and the step index
are rotated although the new word already reached them in part, with an
error of at most ``a 64 / N`` turns, 0.20 rad at 1K and half a carrier and
0.003 rad at 8K and 0.07 carriers.

The CP check then decides the integer only. Every window that it checks is
read after the step and rotated by it, so it sees the integer part of the
residual, ``k`` with ``k + a`` the residual, and its result is applied as
it is. Near half a carrier ``a`` can take either sign, and ``k`` then lies
on the other side, so the total correction is the residual in both cases.

The angle at 1K to 8K is the least precise part of the step. The unit
tests give errors of up to 0.0025 carriers at 1K and 0.0029 at 8K at 20 dB
(table below), and without a refinement the word of ``t2_mer_noiseless_1k``
stayed 0.0036 carriers off, without noise. That is a band-centre phase step of 0.024 rad a
symbol, which the FLL gains do not remove within the run. The residual also
moves the line of the centre carrier from symbol to symbol, so the
centre-carrier correction cannot hold it, and carriers 419 to 433 read about
21 dB. The CPE step of a pair of consecutive symbols is far more precise
there, and the pair pull-in had left the word at 0.0000 carriers in the same
test. At 1K to 8K the step is therefore refined once from a pair. The
refinement is armed by a CP result that is ok, taken while ``ctl_cp_en`` is
high and the loops are not frozen, after the step at the guard found. A zero
result arms it for the next pair, and an integer correction arms it with the
first pair after it skipped and the live rule of section 3.6 applied, so the
pair is windowed after the step and after the integer. The pair must meet
the conditions of the pull-in of section 3.6, and its scaled step ``phi_c``
is then the residual that the angle left, far inside the alias limit.

::

    I_f <- I_f + (phi_c * (CTL_P1SP >> (log2 N - 10)) >>> 16)     if |phi_c| < 2^12
    I_f <- I_f                                                     otherwise

The alias rules and the move onto ``a`` of section 3.6 are not applied. A
step of 1/16 carrier or more cannot be the residual of the angle, whose
error is at least eight times smaller (0.0078 carriers at 8K, a guard of
1/128 and 5 dB), and comes from a biased pair, such as a pair near half a
carrier. It is dropped and the FLL is left to act on the residual. In both cases the proportional term and the slope prediction are
cleared, the refinement is not armed again before a restart, and the
sampling pull-in armed by the step at the guard found goes on without a new
start.
With the refinement, ``t2_mer_noiseless_1k`` holds the word at 0.0000
carriers from lock to the end of the run, and its centre carriers read
32.94 dB on P2 and 37.98 dB on data. ``t2_mer_noiseless_8k`` holds it at
-0.0001 carriers.

At 16K and 32K the step is not refined. The angle there is within 0.0006 to
0.0016 carriers at 20 dB and up to 60 ppm, and a pair would not improve on
it, because its CPE step at 32K and 50 ppm carries 0.012 carriers of
drift. A T2 frame also has one P2 symbol at these sizes, so no pair of
consecutive symbols exists before lock, and a refinement would first act on the first pair of
data symbols after the P2 cells were used.

Where no beat was taken by the time the guard is found, or the loops were
frozen then, the step waits for the CP result and is not reported, and
``trk_rot_wait`` stays low. At 16K and 32K it is then made from the guard
correlation if a beat has been taken by that time. The CP result then comes
from a P2 symbol that still carries the whole residual, so a value of ``a``
of 3/8 carrier or more on the other side of a known lean belongs to the
neighbouring integer, and the step is moved by one carrier toward the lean.
Below 3/8 carrier the best offset is the nearest integer, while the lean of
one P2 symbol at 32K and 0.30 carriers was seen on the wrong side
(``trk_gifrac_32k`` with seed 5). Otherwise, and at 1K to 8K, the pair
pull-in of section 3.6 is armed, and the angle settles its alias where a
beat has been taken by the CP result. At 16K and 32K the pair pull-in finds
no pair before lock.

The error of the measurement was computed with the floating-point form of
the gate at lag ``N`` on AWGN at 0 ppm, over 8 periods at 16K and 10 at 32K,
fewer than the 11 that a guard search of 12 runs leaves after the skip. It
is listed below in carriers, rms over six draws. The unit tests measure the
fixed-point step against the applied residual, with beats at the best lag
of five at 16K and 32K and at lag ``N`` at 1K and 8K, each over four
periods after the skip.

======  =========  ============  ============  ==================================
Size    Guard      5 dB SNR      25 dB SNR     Measured by
======  =========  ============  ============  ==================================
16K     1/128      0.0019        0.0011        computed
16K     1/8        0.0010        0.0003        computed, and at 20 dB within
                                               0.0013 at -60 to +60 ppm
                                               (``trk_gifrac_16k_*``)
32K     1/128      0.0022        0.0011        computed
32K     1/8        0.0006        0.0001        computed; within 0.0006 at 20 dB
                                               (``trk_gifrac_32k``), 0.0016 at
                                               -60 to +60 ppm
                                               (``trk_gifrac_32k_[pm]*``) and
                                               0.0009 at 5 dB and +50 ppm
                                               (``trk_gifrac_32k_5db``)
1K      1/8        not computed  not computed  within 0.0025 at 20 dB
                                               (``trk_gifrac_1k``)
8K      1/8        not computed  not computed  within 0.0029 at 20 dB and
                                               +50 ppm (``trk_gifrac_8k``)
8K      1/128      not computed  not computed  within 0.0078 at 5 dB
                                               (``trk_gifrac_8k_g128``)
======  =========  ============  ============  ==================================

3.7 Collapse
------------

``trk_collapse`` rises when ``rho`` is below ``CTL_CPCOL`` (U0.8) for four
consecutive symbols with valid products and falls at the first symbol above
it. ``trk_col_valid`` pulses with every such symbol result, with or without
a change of ``trk_collapse``, so the control unit can count the symbols that
could have cleared it. Without signal ``rho`` is about ``1 / sqrt(number of CPs)``, about 0.25 at
1K, so ``CTL_CPCOL`` must sit above that.

3.8 Window placement
--------------------

The window is placed so that the midpoint of the first and the last path lies
``CTL_WADV`` samples after the window start. A channel whose paths span ``s``
samples then starts ``CTL_WADV - s/2`` samples after the window start, and
with ``CTL_WADV = N_G / 2`` every path lies in the guard while ``s`` is at
most ``N_G``, with the same margin ``(N_G - s) / 2`` at both ends. The
midpoint is used rather than the first path because it is the centre of the
delay profile that the Wiener banks are turned to (Bolero-DEMOD
Architecture, section 6.1), and because the main-lobe width of each path
widens the measured span by the same amount at both ends, so the midpoint
is not biased by it.

An impulse-response job (``KIND_CIR``) of this channel unloads ``M`` taps
``n = 0`` to ``M - 1`` at a pilot spacing of ``S`` carriers, which cover
``N / S`` samples. ``S`` is ``CFG_DX`` of the job's bank for a data job and
``CFG_P2DX`` for the job of a probe (``JT_STYPE = STYPE_PROBE``). A path of
delay ``tau`` samples from the window start lies at tap ``n = tau S M / N``.
Taps are read as delays within half a job either side of the advance. With
the centre tap

::

    c = (CTL_WADV * S) >> (log2 N - log2 M)

the taps are read within ``c - M/2`` to ``c + M/2``. With ``L = c - M/2``,
``r = L mod M`` and ``B = L - r``, a tap ``n >= r`` is early and stands for
``B + n``, and a tap ``n < r`` is late and stands for ``B + M + n``. The
centre tap can lie beyond half the job (``CTL_WADV`` above ``N / (2 S)``,
for instance a guard of 1/4 at ``S = 6``), and the late region then holds
the taps that wrapped past the end of the job. The power of every tap is
reduced to its level in half-octaves (1.5 dB), and for each of the 64
levels and for the early and late regions separately the earliest and the
latest tap at or above that level are kept, so no tap needs storing. At the
last tap the level 12 dB (eight half-octaves) below the peak selects the
paths. The first path is the earliest early tap at that level, or the
earliest late tap when no early tap reaches it. The last path is the latest
late tap, or the latest early tap when no late tap reaches the level. With
``f`` and ``l`` the taps that the two stand for,

::

    mid         = ((|f + l| << (log2 N - log2 M)) + S) / (2 S)      serial divider
    trk_win_off = JT_WOFF of the job + sign(f + l) mid - CTL_WADV

pulses on ``trk_win_valid``, saturated to 16 bits, with the job's ``JT_FRM``
on ``trk_win_frame``, while ``ctl_trk_en`` is
high and ``ctl_trk_freeze`` low, unless it would move the window by one
sample or less (``|sign(f + l) mid - CTL_WADV| <= 1``). The midpoint is
rounded half away from zero. The dead band keeps the window still on a
two-path channel, whose first and last taps at the level move by a sidelobe
with the noise of each job and would otherwise move the window back and
forth by a sample. The threshold is fixed in the unit, because the control vector has no
field for it, and its 1.5 dB granularity decides paths that lie within 1.5
dB of 12 dB below the peak either way.

A window probe is the first P2 window of a T2 acquisition frame,
transformed once so that its P2 pilots give an impulse response before the
window is requested again as the P2 symbol (``bol_gi`` holds the channel's
windows until the probe is decided). Its job is searched as above at
``S = CFG_P2DX``, and its request is made under the same enable and dead
band, and only if no integer carrier correction (section 3.2) was made
from the probe's own sweep or since its data job began, because its pilots
would then lie on the wrong bins. A probe also makes no request that moves
the window by more than ``N / (2 S) - N_G / 2`` samples. With
``move = sign(f + l) mid - CTL_WADV`` it requests only when

::

    S (2 |move| + N_G) <= N

with ``N_G`` the guard length of the last ``gi_found_valid``, held until
``ctl_restart`` and zero before it. A probe also requests only a move of
more than ``N_G / 16`` samples (``16 |move| > N_G``). Its response comes
from the P2 pilots of one symbol, whose midpoint wanders by a few samples
against the time-filtered data responses (2 to 4 samples on a 0 dB pair in
``t2_mer_echo_1k``), and a smaller move brings no path into the guard. The
bound takes two pipeline cycles
after the divider, a six-bit by 19-bit product and its compare, and data
requests pass through the same stages.

The job of a probe is formed from its data job and holds at least 512
taps, so its last tap comes at least 512 cycles after the last beat of the
data job, and ``trk_chk`` asserts that the CP result of that symbol and any
correction from it are made by then.

``trk_probe_done`` pulses once per probe, in the cycle after its decision.
When a request is made this is the cycle after ``trk_win_valid``. A move
in either dead band or beyond the bound is decided at the end of the search,
and a refused request (enable low, freeze, a correction) at the last tap of
the job, or of the pair in MISO. ``trk_win_frame`` holds the probe's
``JT_FRM`` in the cycle of ``trk_probe_done``. A probe job that ends while the search of an
earlier job is still running makes no request and is reported done. Data
jobs never pulse ``trk_probe_done``.

The reading of taps around the advance assumes that the paths of the job lie
within ``N / (2 S)`` samples of it. Once a request has taken effect this
holds for every channel whose span is below ``N / S`` less twice the largest
move between two jobs. A path beyond half a job from the advance is read on
the wrong side and moves the window by ``N / S`` samples less its delay.
The first job of an acquisition is the probe of its first P2 window, or the
first data job in DVB-T, and comes from a window placed on the middle grid
of the guard-interval run (Bolero-DEMOD Architecture, section 7), which can
lie up to about ``N_G / 2`` from the midpoint of the paths. A path of a probe
can then be read folded. At 1K with a guard of 128, ``CTL_WADV`` 64 and
``P2DX`` 6, a 0 dB pair 120 samples apart with the window 43 samples late
has paths at -39 and +81 samples. The first is read at +131.7, and a request
would move the window 42 samples later and leave a path 81 samples outside
the guard, where the grid left 39. A folded reading is off by ``N / (2 S)``
samples, and for a grid error below ``N_G / 2`` its move exceeds the bound,
so it is always refused. A probe is therefore never placed worse than the
grid. The bound is 21 samples at ``P2DX`` 6 in that example and 106 samples
at ``P2DX`` 3, where the same pair is read unfolded and centred, and no
probe request is made at ``S = 6`` with a guard of ``N / 4``. Data jobs have
no such bound.

3.8.1 Echoes at the guard
~~~~~~~~~~~~~~~~~~~~~~~~~

A 0 dB echo of delay ``d`` inside the guard places the window
``(N_G - d) / 2`` samples ahead of the first path, so neither path causes
intersymbol interference, and the figures degrade only by the notches of
the two-path channel, as in the float receiver. A 0 dB echo ``e`` samples
past the guard (``d = N_G + e``) places the window ``e / 2`` samples after
the first path. Each path then has ``e / 2`` samples outside the guard. The
intersymbol and intercarrier interference together have about ``e / N`` of
the received power for two equal paths, wherever the window lies between the
two paths, so the signal-to-interference ratio of the transform output is
about ``10 log10(N / e)`` dB (18.1 dB for ``e = 16`` at 1K, 33.1 dB at 32K).
The MER of P2 and data cells falls by that interference together with the
noise. Loss of lock is decided by P1 misses, the CP correlation and the
timeouts (Bolero-DEMOD Architecture, section 7). None of them uses the
channel estimate, and the P1 detection does not depend on the window, so
an echo past the guard that appears after lock does not by itself end it.

The channel estimate holds both paths only while ``d`` stays below the span
of the Wiener bank in use, ``(b + 1) N / 32`` samples for bank ``b`` of the
project's table set, centred on the advance, and below ``N / Dx``. P2
symbols use bank ``b + 1`` at the P2 pilot spacing, so at ``P2DX = 6`` the
data bank can be no wider than ``N / 8`` samples and the P2 bank no wider
than ``5 N / 32``. A 0 dB pair 144 samples apart at 1K then lies outside
the data bank and at 90 percent of the half-span of the P2 bank, and the
data estimate misses both paths. The P2 symbols that carry L1 are placed
from the probe of their frame, and the first locked frame keeps the offset
of the last acquisition frame, so from the first P2 symbol on they follow
the midpoint rule rather than the guard-interval grid, which for a pair
close to the guard can lie tens of samples from the midpoint
(Bolero-DEMOD Architecture, section 7).
``echo_past_guard_1k`` and ``echo_past_guard_32k`` measure the figures
against the float receiver, which places its window by the same rule.

A MISO symbol gives a pair of jobs of ``M2`` taps each, one per pilot class
(architecture, section 6.5). The even-class job is labelled from 0 and the
odd-class job from ``M2``, so a job of a bank with ``CFG_MISO`` set whose
first label has bit ``log2 M2`` set continues the search of the job before
it. Its taps are taken modulo ``M2``, the peak and the levels run on, and a
tap of the second job replaces a kept tap of the same level and region when
it is earlier. The request follows the last tap of the second job, and the
delay is ``tau = n 2^(log2 N - log2 M2) / (2 S)``, so the first path is the
earliest path of either transmitter, also when the two cancel in one class.
The spacing ``2 S`` is held in six bits (12 at most for a probe). No T2 pilot pattern has a Dx above
24, but the registers accept a Dx of 32, whose spacing of 64 wraps to 0.

A pair of paths further apart than the span of a job is read folded, and the
first job after acquisition cannot tell the two readings apart. At 1K with
guard 1/8, ``CTL_WADV`` 64 and Dx 6, a -6 dB echo at 115 samples with the
first job's timing on the main path is read folded, the midpoint moves the
window 28 samples early, and the next midpoint falls in the dead band, so
the echo stays 79 samples past the guard. A probe refuses that move, whose
bound at ``P2DX`` 6 is 21 samples, but the first data job at Dx 6 reads
the pair from the same window in the same way. Choosing between the two readings
on that first job, or rejecting a result that leaves a path outside the
guard, would avoid it. Neither is built.

3.9 Sampling pull-in
--------------------

The sampling loop of section 3.5 runs with gains of 2^-12 and less, so alone
it would take thousands of symbols to remove a 50 ppm offset, and the window
would follow the drift meanwhile. The unit therefore sets the timing
integrator in three steps from the mean timing error of a few symbols, in
the same way as the fractional pull-in sets the frequency integrator.

The fractional step arms the sampling pull-in and clears its sum, whether
it is made from the guard correlation (section 3.6.1) or from a pair. The
refinement of section 3.6.1 leaves the timing alone, so it does not arm the
pull-in, and its own pair and the pairs taken while it is armed are
counted. While a pair pull-in is armed no pair is counted, because its
step clears the sum. The timing error ``e_t`` of every symbol that updates the loops
(section 3.5) and has ``rho`` of at least both ``CTL_CPCOL`` and 3/4 is
added to a 53-bit sum. The floor of 3/4 passes over an acquisition window
that overlaps the next P1, which the P1 detection does not yet block and
whose drift is meaningless. When the sum holds the count ``C`` of the step

::

    I_t <- I_t + ((sum / C) * floor(gi_fac / 2) >>> 15)

with ``gi_fac = floor(2^(16 + log2 N) / (N + N_G))`` from the fractional
step, because ``e_t`` is the drift over ``N`` samples and the symbols are
``N + N_G`` apart. The proportional term and the slope prediction are
cleared with it, because the prediction still holds the old drift, which at
32K would turn the next pair by about 10 rad across the band. The multiply
adds 17 cycles to the sequencer on that symbol only.

The steps are listed below, with ``M = 2^min(15 - log2 N, 5)``.

======  ==============  ==============================================
Step    Count ``C``     Purpose
======  ==============  ==============================================
1       1               removes the offset on the first counted pair
2       1               removes what the estimate of one pair left
3       ``M`` (32 at    averages the noise of the estimate
        1K, 1 at 32K)
======  ==============  ==============================================

After each step the sum is cleared, and a pair is counted only when the
window start (``JT_WSTART``) of its first symbol is at or after
``ring_widx + 64`` as read when the step was added, because an earlier pair
straddles the rate step or lies wholly before it (the margin is that of the
live rule of section 3.6). Such a pair measures the old rate, so it also
leaves the sampling loop of section 3.5 and the slope prediction alone, and
only the FLL takes it. Without this rule a pair that a T2 acquisition at 1K
windows from the ring after the pair of step 1 put the old drift back into
the prediction and, with ``CTL_SCO_KP`` 2, a quarter of the old offset into
the proportional term, which step 2 then left in the integrator. The pair
that completes a step adds its error through the step only, not also
through the integral path. The pull-in ends with step 3. It is made once
for every arming, and ``ctl_restart`` disarms it.

The steps from a single pair are needed because a T2 acquisition gives
pairs only between its P2 symbols (section 3.3, a probe forms none), one
a frame with two P2 symbols, and the data of the first locked frame must
arrive at the corrected rate. With two P2 symbols a frame at 1K, step 1 is taken on the
P2 pair of the frame of the CP result and step 2 on the next pair windowed
after step 1, which can be that of the first locked frame, too late for its
first data symbols. Step 1 must therefore meet the target by itself. Without
noise, step 1 left 0.30 and 0.69 ppm of +50 and -50 ppm, within 0.02 ppm of
the float estimator on the same pair, and step 2 left 0.24 and 0.08 ppm on
every data symbol of the first locked frame (``trk_timpull_1k_p50``,
``trk_timpull_1k_m50``). At the guard of 1/16, carrier fractions and loop
shifts of ``trk_timpull_1k_p50_f354`` and ``trk_timpull_1k_m50_f171``, step
1 left 0.15 and 0.33 ppm. The estimate of one pair has the noise of one
symbol's drift estimate (section 4), 28 % of the 50 ppm drift at 1K, 8 %
at 8K and 1.3 % at 32K at 20 dB, and the carrier interference of that
error lies, by computation, 17 dB (8K) to 24 dB (1K) below the noise at
every SNR at these sizes, because both scale with the noise. Step 3 is
expected to leave about 2.5, 2 and 0.7 ppm at 20 dB at these sizes.

4 Fixed-Point Table
===================

The quantization points are listed below. "Model" is the floating-point
estimator of this section on the same bins.

======================  ========  ==========  ==========  =====================================  ======================
Point                   Width     Rounding    Saturation  Contribution                           Measured by
======================  ========  ==========  ==========  =====================================  ======================
Bin power (CP check)    17 bits   truncation  none        every offset found                     trk_cp_1k_r64
Normalized metrics      18 bits   truncation  none        every offset found                     trk_cp_8k_r8
CP product              22 bits   nearest     yes         included below                         trk_est_1k
Derotation angle        12 bits   nearest     wrap        included below                         trk_est_1k
Derotated product       25 bits   nearest     none        included below                         trk_est_1k
Block sum               18 bits   truncation  yes         included below                         trk_est_1k
CORDIC angle            16 bits   nearest     wrap        CPE step within 0.59 mrad (1K),        trk_est_1k
                                                          3.1 mrad (32K) of the model            trk_est_32k_50ppm
Slope distance sums     31, 22    exact       none        exact integers                         trk_est_1k
Slope distance ``D``    32 bits   truncation  none        Q16, included below                    trk_est_1k
Slope ``e``             32 bits   truncation  yes         drift within 38 LSB (1K), 15 LSB       trk_est_1k
                                                          (32K) of the model                     trk_est_32k_50ppm
Centroid                16 bits   truncation  none        included in the CPE step               trk_est_1k
Band-centre phase       16 bits   truncation  wrap        within 0.23 mrad of the model          trk_loop
``rho``                 8 bits    truncation  255         within 1 LSB of the model              trk_collapse
Loop errors, outputs    48, 32    truncation  32 bits     exact against the PI equations         trk_loop
Tap level               6 bits    truncation  none        1.5 dB steps of the threshold          trk_win_1k
Path delay              16 bits   truncation  yes         exact against the integer formula      trk_win_32k
======================  ========  ==========  ==========  =====================================  ======================

The figures are printed by the tests, run with ``make test TEST=<name>``.
The drift LSB is 2^-28 of a turn per carrier per symbol. The test thresholds
are the unit's own: CPE step within 10 mrad, band-centre phase within 20 mrad
and drift within 8 LSB of the 16-bit slope argument of the model, and loop
outputs exact.

Against the applied impairment at 20 dB SNR, the drift estimate of one symbol
had an rms error of 0.018 samples at 1K (50 ppm, 0.064 samples a symbol),
0.042 at 8K (0.512) and 0.024 at 32K (1.88), with means within 0.005 samples
of the applied drift (trk_est_1k, trk_est_8k_rand, trk_est_32k_50ppm). The CPE
step had an rms error of 17 mrad at 1K, 7.6 mrad at 8K and 3.0 mrad at 32K
against the applied phase step referred to the CP centroid. Referred to
carrier 0, the same estimates gave 45, 109 and 63 mrad, because the slope
noise is then multiplied by the distance from the CP centroid to carrier 0.

5 Tests
=======

Each test builds unload beats with NumPy: the continual pilots of the project
table set with the frame pilot signs, QPSK data, a two-path channel, noise, a
common phase, the timing slope of the window offset and a drift, and an
integer offset. The testbench writes the same continual-pilot list into both
banks of ``TBL_CPL`` and loads ``TBL_PN`` over the table bus before traffic.
The P2 tests send every P2 pilot at the P2 amplitude in place of the
continual pilots. The tests are listed below.

=========================  ============================================================
Test                       Checks
=========================  ============================================================
trk_cp_1k_r64              offsets -57, 0, 23, 64 and -64 at ``R = 64``, 1K, 16 dB
trk_cp_8k_r8               offsets -8, 3, 0 and 8 at ``R = 8``, 8K
trk_est_1k                 CPE step, band-centre phase and drift against the model,
                           1K, 50 ppm, a window move, a beat of another channel
trk_est_8k_rand            the same at 8K with a random initial state
trk_est_32k_50ppm          the same at 32K, 1.88 samples a symbol
trk_est_32k_m50ppm         the same at -50 ppm
trk_est_8k_dvbt            DVB-T symbols at 8K, 30 ppm, no frame pilot signs
trk_cp_p2_1k               P2 symbols, ``CFG_P2DX`` 6, offsets -2, 0, 1 and 2 at
                           ``R = 2``, 1K, 16 dB
trk_cp_p2_32k              P2 symbols, ``CFG_P2DX`` 3, offsets -1, 0 and 1 at
                           ``R = 1``, 32K, 16 dB
trk_cp_p2_32k_res42        the same at 25 dB with a fractional residual of 0.42
                           carriers spread into the neighbouring bins, offsets -1, 0,
                           1, 1, 0 and -1, every sweep ok at the right offset
trk_cp_carrier0_b2b        DVB-T symbols back to back (no idle cycle) whose list holds
                           carrier 0 only, offsets 0, 1 and 0 at ``R = 1``, 1K,
                           25 dB: every sweep finds the pilot at carrier 0
trk_cp_acq_data            T2 data symbols of a bank with ``CFG_LDATA`` zero: no CP
                           result, 1K
trk_est_p2_1k              CPE step, band-centre phase and drift of P2 symbols against
                           the model on the product subset, 1K, ``CFG_P2DX`` 6
trk_est_p2_data_1k         four P2 symbols then six data symbols: a zero step and no
                           products at the first data symbol, the rest against the
                           model, 1K
trk_est_fc_move_1k         two P2 symbols, data symbols with a move of 5 samples,
                           a closing symbol with a move of -9 and two P2 symbols
                           with a move of 4 at the first: every step without
                           products within 2 mrad of ``-2 pi kc D / N``, the rest
                           against the model, 1K
trk_loop                   a frequency step, loops against the PI equations, freeze
                           for three symbols, restart, reset in mid-symbol with the
                           next beat in the first cycle after reset
trk_loop_vl                trk_loop under Verilator
trk_collapse               four symbols without signal raise ``trk_collapse``, the
                           correlation against the model
trk_win_1k                 eight impulse responses with early paths, echoes below the
                           threshold, a late echo, a 0 dB pair read across the
                           early boundary, ``ctl_trk_en`` low and freeze; offsets
                           exact against the midpoint rule, 1K, ``Dx = 3``
trk_win_32k                the same at 32K, ``M = 16384``
trk_win_8k_vl              8K, ``Dx = 12``, ``CTL_WADV`` 400 (centre tap past half the
                           job), under Verilator
trk_win_miso_1k            six MISO pairs at 1K, ``Dx = 3``: equal paths in antiphase,
                           a second transmitter at 92 samples, a pre-echo in one class,
                           the first path in the odd job after a later one in the even
                           job, ``ctl_trk_en`` low and freeze; offsets exact (full suite)
trk_probe_1k               window probes at 1K, ``CFG_P2DX`` 3, Dx 6, ``CTL_WADV`` 32,
                           each a probe data job and its job of a first path and a
                           -6 dB path 40 samples later: the request at the midpoint
                           with P2DX spacing and done the cycle after, no request
                           with ``ctl_trk_en`` low, with freeze, after an integer
                           correction from the probe's sweep, a request after a
                           correction made before the probe, a data job at Dx with
                           no done, a probe in the dead band with done; offsets and
                           frames exact against the midpoint rule, every probe in
                           the CP check, a CPE result for every probe with the sum
                           and status unchanged and no ``trk_col_valid``
trk_probe_32k              the same at 32K, ``CFG_P2DX`` 6, Dx 12, ``CTL_WADV`` 256
trk_probe_32k_miso         the same with MISO pairs, spacing ``2 CFG_P2DX``
trk_probe_fold_1k          the fold bound at 1K, guard found 128, ``CFG_P2DX`` 6, Dx 6,
                           ``CTL_WADV`` 64: a 0 dB pair at -39 and +81 samples read
                           folded, no request and done; probe moves of 20 (request),
                           23 and -23 samples (none) about the bound of 21, and a
                           data job moving 40 samples, requested; offsets and frames
                           exact against the midpoint rule and the bound
trk_probe_fold_1k_p2dx3    the same at ``CFG_P2DX`` 3 (bound 106): the pair read
                           unfolded and centred by a request of -43 samples, every
                           probe requested
trk_probe_sweep_1k         probes and their P2 jobs at 1K, ``CFG_P2DX`` 3, each data
                           job with two equal best candidates, so every sweep fails:
                           the P2 job after a probe that took part gives no CP
                           result, after a probe with ``ctl_cp_en`` low it gives one,
                           and a P2 job of the next symbol after a probe gives one
                           (five failed sweeps, not six); a CPE result for every
                           data job, and the P2 job after the probe pairs with the
                           next P2 symbol
trk_probe_pair_1k          three P2 symbols, the second preceded by its probe, then
                           data symbols, with the loops on: every result equal to
                           a run of the same symbols without the probe, and
                           against the model, 1K, ``CFG_P2DX`` 6
trk_pull_8k                pull-in of 0.35 carriers after a zero CP result, and after an
                           integer correction of two carriers, at 8K, with the leakage
                           of the offset into neighbouring bins; output exact against
                           the pull-in arithmetic on the reported CPE step, and within
                           0.02 carriers of the applied offset
trk_pull_8k_alias          -0.43 carriers at a guard of 1/4, past the 0.40 limit of the
                           step, resolved by the lean
trk_pull_32k_50ppm         -0.35 carriers at 32K and 50 ppm, with the first pair passed
                           over
trk_pull_ring_1k           +0.70 carriers on P2 symbols at 1K: a correction of one
                           carrier, four symbols from the ring still at +0.70, then
                           live symbols; the pull-in is taken on the first live pair
                           and lands within 0.02 carriers of +0.70
trk_pull_half_gi_1k        as ``trk_pull_ring_1k`` at +0.50 carriers with the guard
                           correlation given after the guard found, so that the step
                           waits for the CP result: a correction of one carrier, the
                           live pair taken, the alias and the value from the guard
                           correlation, within 0.02 carriers of +0.50, and no step
                           reported to the ring
trk_gifrac_32k             three acquisitions at 32K of one P2 symbol taken from the
                           ring and one data symbol of an acquisition bank, with
                           guard correlation beats at 20 dB whose samples before
                           the first beat carry another quarter carrier, and the
                           guard found before the first symbol: +0.30, +0.60
                           and -0.42 carriers, each correction within 0.01
                           carriers. The P2 symbol carries what the ring rotation
                           leaves, the residual less the float angle. The step
                           reported to the ring lies within 0.002 carriers of the
                           float angle and within 0.0005 of the correction less the
                           CP integer, with the size and ``ring_widx + 64`` as index,
                           once per acquisition and before the first symbol
trk_gifrac_1k              the same at 1K, ``CFG_P2DX`` 6, guard 1/8, lag ``N``:
                           +0.30, +0.60, -0.42 and +0.50 carriers
trk_gifrac_8k              the same at 8K and +50 ppm: +0.07, -0.30 and +0.45
                           carriers
trk_gifrac_8k_g128         8K, a guard of 1/128 and 5 dB: +0.30 and -0.10 carriers
trk_gifrac_16k_p50         the same at 16K and +50 ppm, the beats at the best of
                           lags ``N - 2`` to ``N + 2`` (also ``_m50``, ``_p60`` and
                           ``_m60`` at -50, +60 and -60 ppm)
trk_gifrac_32k_p50         the same at 32K (also ``_m50``, ``_p60`` and ``_m60``)
trk_gifrac_32k_5db         32K, +50 ppm, 5 dB, +0.125, -0.125 and +1.125 carriers
trk_refine_1k              the step at the guard found for +0.30 carriers at 1K,
                           ``CFG_P2DX`` 6, guard 1/8, 40 dB, followed by P2 symbols
                           that carry a residual of +0.004, -0.004 and +0.10
                           carriers, one acquisition each. The word less the ring
                           step and the CP integer lies within 0.0005 carriers of
                           the residual after one refinement, and of zero for
                           +0.10, which the bound rejects
trk_refine_8k              the same at 8K for -0.20 carriers, residuals +0.003
                           and -0.08 carriers
trk_pull_8k_g128           +0.30 carriers at 8K, a guard of 1/128 and 5 dB with the
                           guard correlation given after the guard found; the first
                           candidate is kept
                           where the second lay 0.008 carriers nearer the angle,
                           within 0.02 carriers of +0.30
trk_pull_move_2k           DVB-T 2K, guard 1/32, +0.10 carriers, the window moved by
                           -6 samples inside the first pair, with the bins turned
                           about the centre carrier; the pull-in is taken on the
                           next pair, within 0.02 carriers of +0.10
trk_timpull_1k_p50         sampling pull-in at 1K, +50 ppm, 80 dB, ``CFG_P2DX`` 6:
                           the step at the guard found, two acquisition frames of
                           two P2 symbols and a locked frame of two P2 and four
                           data symbols, the loops closed as described below; the
                           sampling offset left on every data symbol of the locked
                           frame is within 2 ppm, whose carrier interference (-61 dB
                           by computation) costs at most 0.14 dB of the noiseless
                           data MER of 45.7 dB at 1K (``t2_mer_noiseless_1k``). The
                           first step alone, from the first pair, must also leave
                           at most 2 ppm and lie within 8 LSB of the slope
                           argument of the float estimator on that pair
trk_timpull_1k_m50         the same at -50 ppm
trk_timpull_1k_p50_f354    the same at a guard of 1/16, +0.354 carriers and the
                           loop shifts 2, 6, 2 and 6 of ``C_TRK0``
trk_timpull_1k_m50_f171    the same at -50 ppm and +0.171 carriers
=========================  ============================================================

The comparison with the model starts at the second symbol with products after
a restart, because the first has no slope prediction. At 32K and 50 ppm that
symbol's products turn by about 10 rad across the band before derotation, so
its CPE step is not accurate and is not checked.

The sampling pull-in tests close the loops around the testbench. Each is
run again with a stimulus that follows the words of the run before, a
result taking effect two symbol periods after the start of its symbol, until
the words repeat. Their timing slope turns the carriers about the centre
carrier, as a sampling offset does, and not about label 0. The pull-in is
also exercised at the top level by ``sync_50ppm_plus_1k`` and
``sync_50ppm_minus_1k`` (``make test SUITE=full TEST='sync_50ppm_*_1k'``).

The bound checker ``trk_chk`` asserts one-cycle result pulses, that a
symbol's sums are taken before the next ones arrive, that the sequencer
finishes within 400 cycles, that the guard-correlation step at the guard
found is made once per restart, that ``trk_rot_wait`` rises only the cycle
after a guard found, ends within 400 cycles with ``trk_rot_valid`` or a
restart, that ``trk_rot_valid`` is a one-cycle pulse, that the count of
the sampling pull-in never passes that of its step and its steps from a
single pair take one pair each, that ``trk_probe_done`` is a one-cycle
pulse, that no CP result or correction is pending when a probe is decided,
and that the unit never drives the table bus. The loop tests are open loop: the stimulus does not follow
``trk_frq`` and ``trk_tim``, so the loop filter is checked against its
equations and not for closed-loop settling.

6 Synthesis
===========

At the slow corner with the 2.5 ns clock (``make synth-unit UNIT=trk``) the
unit took 60,691 cells and 12,154 registers, 22,333 um^2 without the macros.
The layout estimate meets the clock with 74 ps to spare. Before repair, with
ideal clocks, the last step of the serial multiplier (add and negate, 64 bits)
is the worst path at -68 ps. The pilot-sign copy (4,096 bits) stays in flops,
as ``bol_ram_sp`` maps arrays of that size, and the CP bitmap (4,096 by 8
bits) takes two ``fakeram7_2048x39`` macros of which it uses 8 of 39 columns.
The two CP memories take one such macro each.

The figures above come from an earlier RTL. On the present RTL the same
target gave 82,185 cells and 16,272 registers, 25,494 um^2 without the
macros, and the layout estimate meets the clock with 46 ps to spare. Before
repair, with ideal clocks, the worst path runs from ``gi_corr`` to the
correlation gate ``u_gifrac.qual_q`` (-173 ps), the next from the bank bit
of ``fo_tag`` through the spacing select to the centre-tap product
``u_win.centre_prod_q`` (-56 ps), and 67 ends have negative slack. No path
into the fold bound of section 3.8 has negative slack. The unit was not
laid out again.

The release build (``MAX_FFT_LOG2`` = 13) was laid out with ``make pnr-unit
UNIT=trk`` and meets the clock at both corners, with 127 ps to spare at the
slow one. Its worst path runs from ``ctl_trk_freeze`` through the operand
select of the loop integrator to ``u_loop.int_f_q`` (the update step of
``bol_trk_loop.v``). That layout was made before the held symbol sums moved
to ``bol_trk_hold.v``, and it was not repeated.

7 Status Word
=============

The fields of ``trk_stat`` are listed below.

=========  ======================================================================
Bits       Field
=========  ======================================================================
[15:0]     CPE step of the last symbol at carrier 0, 2 pi = 2^16
[31:16]    drift, 2^-28 of a turn per carrier per symbol, saturated; the drift in
           samples a symbol is ``-value * 16 * N / 2^32``
[47:32]    phase step at the band centre, 2 pi = 2^16 (carrier frequency error)
[55:48]    CP correlation ``rho``, U0.8
[63:56]    offset of the last CP sweep, signed
=========  ======================================================================
