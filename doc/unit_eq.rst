==========================
bol_eq Equalizer
==========================

1 Function
==========

``bol_eq`` takes one beat per carrier from ``bol_chest`` (received cell,
channel estimate, class and pilot value) and divides each cell by its channel
estimate. The reciprocal of ``|H|^2`` is formed by Newton-Raphson iteration,
and the block exponents of cell and estimate are aligned so that the cell
leaves in constellation units, signed Q3.12. With ``CFG_MISO`` set, pairs of
data cells are combined with both transmitters' estimates (Alamouti). The
unit estimates the noise variance from the residuals of the continual pilots,
gives each cell its CSI, the estimated signal-to-noise ratio of the cell
(section 3.7), and accumulates a per-carrier error energy for MER, readable on
the table bus.

The unit consists of the modules below.

=======================  ==========================================================
Module                   Function
=======================  ==========================================================
``bol_eq``               acceptance, beat fields, output FIFO
``bol_eq_pair``          input queue and Alamouti pairs
``bol_eq_cell``          products, ``|H|^2`` reciprocal, equalized cell
``bol_eq_nv``            pilot residuals, noise variance, CSI, noise report
``bol_eq_nf``            noise factor of a causal data symbol (section 3.6)
``bol_eq_recip``         Newton-Raphson reciprocal (two instances)
``bol_eq_recip_seed``    seed table of the reciprocal, generated
``bol_eq_mer``           decisions and per-carrier MER accumulators
=======================  ==========================================================

2 Ports
=======

The ports are listed below. Streams follow the valid/ready rules of the
interface specification.

===================  ======  ======  =========================================================
Port                 Dir     Width   Meaning
===================  ======  ======  =========================================================
``ctl_vec``          in      1024    control vector, ``CTL_NVSH`` and ``CTL_MERN`` read
``cfg_banks``        in      768     both configuration banks, ``CFG_CONST``, ``CFG_MISO``,
                                     ``CFG_CAUSAL``, ``CFG_WBANK``, ``CFG_DX``, ``CFG_P2DX``,
                                     ``CFG_KTOT``, ``CFG_LDATA``, ``CFG_NFDATA`` and
                                     ``CFG_NFP2`` read
``ctl_restart``      in      1       clears the noise estimate, the MER period in progress
                                     and the complete MER set
``ctl_gen``          in      2       current generation of the channel, compared with the
                                     generation field of ``ce_tag`` (sections 3.5 and 3.8)
``ctl_out_en``       in      1       output enable of the channel, sampled at each symbol's
                                     first beat for the MER period (section 3.8)
``tbl_*``            in/out          table bus, ``TBL_MER`` read only (complete set and
                                     period word, section 3.8); the address and
                                     ``tbl_wdata[31:16]`` of ``TBL_WIENER`` writes are read
                                     for the noise factors (section 3.6)
``chest_wiener_wr``  in      1       ``bol_chest`` writes the ``TBL_WIENER`` word on the bus
                                     in this cycle
``ce_*``             in      stream  carrier beats, k = 0 to ``K_total - 1``; the symbol
                                     type and configuration bank are read from ``ce_tag``
``ce_gap``           in      1       the symbol's channel estimate has a column without
                                     observation, constant over the symbol (section 3.7)
``ce_ready``         out     1       low while the input queue is full
``eq_*``             out     stream  equalized beats, same order and tags
``eq_split``         out     1       with ``eq_valid``: cell of an Alamouti pair equalized
                                     alone as SISO and erased (section 3.2)
``eq_csi_invalid``   out     1       with ``eq_valid``: ``eq_csi`` is not the cell's SNR
                                     estimate (section 3.7)
``eq_stat``          out     64      status word, section 7
===================  ======  ======  =========================================================

3 Algorithm and Pipeline
========================

3.1 Acceptance and output
-------------------------

Beats enter an 8-entry input queue, one a cycle while it has room. A beat
leaves the queue for the pipeline at most once every three cycles, which
sustains 0.33 cells a cycle against the required 0.25. The pipeline has 18
register stages and never stalls. Each beat sent into it reserves a slot of an
8-entry output FIFO, and the queue holds its head while all slots are
reserved, so backpressure on ``eq_ready`` fills the queue and then lowers
``ce_ready`` without a stall inside the pipeline. The job tag is held once per
symbol in one of two registers selected by a symbol parity bit that travels
with each beat. A first beat is taken only when no beat of the symbol two back
is still in the queue, the pipeline or the FIFO.

3.2 Alamouti pairs
------------------

In a symbol whose bank has ``CFG_MISO`` set, the data cells pair up in carrier
order, the first of a pair (A) and the second (B), with the transmitted pair
``(x_A, x_B)`` from the first transmitter and ``(-conj(x_B), conj(x_A))`` from
the second. A waits at the head of the queue until B has been accepted, and
the pilots between them wait behind it, so the output order is kept. The
combined cells are

::

    x_A = (conj(H_A) Y_A + H2_B conj(Y_B)) / (|H_A|^2 + |H2_B|^2)
    x_B = (conj(H_B) Y_B - H2_A conj(Y_A)) / (|H_B|^2 + |H2_A|^2)

with ``H`` from ``ce_h`` and ``H2`` from ``ce_h2`` of each cell, and CSI uses
the same denominator. The sum of the four squares is saturated to 32 bits,
which is reached only with four full-scale parts. The estimates of both
transmitters share ``ce_exp_h``.

An A whose B does not come before the symbol's last beat is the odd cell
described below. An A with seven or more beats between it and its B
(``B - A >= 8`` in carriers) cannot wait, because the queue is full with A at its head and B cannot be accepted.
A then leaves alone and is equalized as SISO, and so is its B, although the
transmitters sent them as a pair. Both cells are erased. They leave with
``eq_split`` set, which ``bol_cell`` places in bit 41 of the cell tag
(interface specification, section 3.2), and with the CSI-invalid flag and a
CSI of zero (section 3.7), so a decoder that weights cells by CSI discards
them. Holding A at the head until B arrives is not possible, because B
waits upstream behind the beats that fill the queue. The mark is
decided when A leaves, before the rest of the symbol is known. If the symbol
then ends without a further data cell, A was in fact the odd cell and its
SISO result is right, but it is still erased. This happens when seven or more
beats lie between the odd cell and the symbol's last beat. With fewer, the
last beat enters the queue while A waits, and A leaves unmarked. A gap of seven or more
non-data carriers between two data cells does not occur with the pilot
patterns and reserved tones of the standard, so the mark is expected only
with a carrier-flag table of another layout. Combining such a pair would need
a queue as long as the longest gap, which the carrier-flag table does not
bound. The noise residual at a pilot uses
``ce_h`` as the pilot's channel, which in MISO is the channel of the pilot's
own sign class (channel estimator specification, section 3.11).

When the data cells of a MISO symbol are odd in number, the last one has no
partner. The first transmitter sends it as in SISO and the second sends
nothing on that carrier, so it is received through ``H1`` alone and is
equalized as SISO with ``ce_h``, and its CSI uses ``|H|^2`` as the
denominator. Its formula is right, so it is not marked, except in the case
of seven or more following beats given above, where it is erased. A cell equalized
alone still belongs to a MISO symbol and keeps the MISO flag of the cell
interface, which follows the bank (interface specification, section 3.2).

The pair logic sets ``eq_split`` on the A that leaves the queue head unpaired
and on the B accepted after it. The flag travels with the beat through the
pipeline, and at the output FIFO it sets the CSI-invalid flag and replaces
the CSI by zero. Only data cells of a symbol whose bank has
``CFG_MISO`` set can carry it, and the bound checker asserts that a beat
with the flag is a data cell.

3.3 Reciprocal
--------------

``|H|^2`` (32 bits) is normalized to ``m * 2^s`` with ``m`` in [1, 2) held as
an 18-bit Q1.17 mantissa. A 64-entry table, addressed by the six fraction bits
below the leading one, seeds ``1/m`` with the reciprocal of the interval
centre (relative error below 2^-7). Two iterations
``r = r (2 - m r)`` follow, each over two stages with 18 by 18 multiplies and
truncation. The reciprocal ``r = 2^17 / m`` is clamped to 1.0. The seed table
``bol_eq_recip_seed.v`` is generated by ``rtl/eq/gen_recip_seed.py``. The
same seven-stage block forms the reciprocal of the noise variance.

3.4 Equalized cell
------------------

``Y conj(H)`` (34 bits, with the Alamouti term) is shifted right by ``max(s - 15, 0)`` with rounding
and saturated to 21 bits, multiplied by ``r``, and shifted right by
``5 + min(s, 15) + e_h - e_c`` with rounding. The result is saturated to
16 bits. A zero estimate gives a zero cell and zero CSI.

3.5 Noise variance
------------------

The noise variance is taken from the continual pilots (class CP) of T2 data
and DVB-T symbols. P2 and frame-closing symbols have no continual pilots
(architecture, section 11.9) and leave the estimate unchanged, so a P2 symbol
after lock takes its CSI from the estimate of the data symbols before it.
In a T2 acquisition no symbol updates the estimate before the first data
symbol of the locked configuration, and the P2 cells of the acquisition
frames carry the full-scale CSI of section 3.7, as the TPS cells of a DVB-T
acquisition do. A continual pilot gives no column to the channel
estimator, so its own noise does not enter its channel estimate, and its
residual carries that noise in full. Scattered, edge, P2 and frame-closing
pilots are not used, because the interpolator gives their own observation a
weight near one in the sharper banks (0.99 and more in banks 3 to 7 of the
project's 6-carrier image), where their residual holds almost no noise.
Frame-closing symbols leave the estimate unchanged, and so do the data
and DVB-T symbols of a configuration with ``CFG_LDATA`` zero (the acquisition
configuration), whose pilot pattern is not yet known, so that their
estimates, made with the wrong pattern, do not corrupt it. A symbol that
arrives with ``ce_gap`` set leaves it unchanged too, because a column of its
channel estimate had no observation and its residuals hold the estimate's
error rather than noise. A DVB-T symbol windowed before the scattered-pilot
phase was confirmed (``JT_NOPHASE`` set, guard-interval unit specification,
section 4.4) leaves it unchanged as well, whatever its bank, because its
symbol index may place the scattered pilots of its channel estimate at the
wrong carriers. Under a DVB-T
acquisition configuration the estimate therefore stays empty until firmware
loads a configuration with ``CFG_LDATA`` set, and the TPS cells of those
symbols carry the nominal CSI of 1.0 with the CSI-invalid flag (section 3.7).
A continual pilot below carrier ``3 S`` or above ``K_total - 1 - 4 S`` is
also left out, with ``S`` the column spacing of the symbol (``CFG_P2DX`` for
a P2 symbol, ``CFG_DX`` otherwise), because the band-edge rule of the
interpolator repeats edge columns there and the estimate carries an
extrapolation error that is not noise.

Only beats of the channel's current generation update the estimate. A symbol
of the old generation that the channel estimator releases in the drain after
a restart is compared with ``ctl_gen`` at s7 and leaves the estimate as the
restart cleared it, so the first symbol of the new generation finds no
estimate.

At a continual pilot the residual ``Y - H ref`` is formed in cell units,
where ``H ref`` is shifted by ``14 + e_c - e_h``, rounded half up and
saturated to 20 bits. Its power is multiplied by the noise factor ``c`` of the
symbol (section 3.6) and updates

::

    sigma^2 <- sigma^2 + (c |Y - H ref|^2 - sigma^2) * 2^-m,
    m = min(ceil(log2 n), CTL_NVSH)

with 16 fraction bits, where ``n`` counts the pilots taken since reset or
restart, this one included. The first pilot (``m = 0``) loads
``c |Y - H ref|^2``, the following ones average with a gain near ``1/n``,
and from pilot ``2^CTL_NVSH`` on the average runs over about ``2^CTL_NVSH``
pilots. The count saturates at 65,535.

A window move early in the estimate restarts it. When the first beat of a
symbol that updates the estimate carries a window offset (``JT_WOFF`` of
``ce_tag``) other than that of the updating symbol before it, and fewer than
``a + 2`` symbols have found an estimate since reset or restart, the
estimate is cleared and ``n`` starts again from zero. Here ``a`` is the
look-ahead of the time filter, ``min(Dy - 1, 3)``, or 0 in causal mode
(chest specification, section 3.2). That symbol then runs as a symbol with
no estimate (below), its first continual pilot loads the estimate and its
cells carry the CSI-invalid flag. The reason is the window of the first data
symbols after lock, which follows the P1 timing until the first window
request of ``bol_trk`` takes effect (tracking specification, section 3.8).
That request comes from the impulse response of the first data symbol,
whose pass waits for the look-ahead, and it took effect at the third data
symbol in csi_echo_1k (``Dy`` 2). Under a 0 dB echo that window can leave a
path outside the span of the data bank, and the residuals of those symbols
then lie far above the noise. Later moves leave the average running,
because by then the window has been placed from an impulse response, and a
restart costs the estimate its pilots and marks a symbol.

The estimate is held in squared cell units of the current symbol and is
rescaled by ``2^(-2 (e_c,new - e_c,old))`` when the first beat of a symbol
changes the cell exponent. The CSI of a symbol uses the estimate as it stood
before that symbol's first beat.

A symbol whose first beat finds no estimate (no continual pilot taken since
reset or restart) follows the estimate as its own continual pilots update
it. The CSI of each of its cells uses the estimate formed from the continual
pilots of the symbol that lie below the cell's carrier, and every cell of the
symbol carries the CSI-invalid flag, because that estimate rests on few
pilots and lies outside the accuracy of section 3.7. A cell below the first
continual pilot taken has no estimate, and neither has any cell of a symbol
that takes no continual pilot. Such a cell reads the nominal CSI of 1.0
(0x3C00) with the flag, so that a decoder that weights cells by CSI gives it
the same weight as its neighbours rather than none.

The flag stays on every cell of the symbols that follow until the estimate
rests on ``2^CTL_NVSH`` continual pilots. A symbol whose first beat finds
fewer pilots taken since reset or restart (``n < 2^CTL_NVSH``) sets the flag on
every cell and keeps the CSI values of its estimate. An average of ``n``
residuals has a standard deviation of about ``4.3 / sqrt(n)`` dB, which is
1.1 dB on the 16 pilots of one 1K symbol, so that the CSI of such a symbol
misses the accuracy of section 3.7 more often than not. With ``CTL_NVSH`` 8
the first unmarked symbol rests on 256 pilots or more, whose average has a
standard deviation of about 0.3 dB. The count is the one that sets the
update gain, so a window move that restarts the estimate also restarts the
marking. A flagged span therefore counts from the restart or from the last
symbol at which a window move restarted the estimate, whichever is later. A
move restarts it only while fewer than ``a + 2`` symbols have found an
estimate, so one move, such as the first window request after lock, adds at
most ``a + 2`` symbols to the span (``eq_csi_settle_1k_move`` flags symbols 0
to 17 for a move at symbol 2, against 0 to 15 without it). At 8K and above
the flag covers at most two data symbols of such a span.

At 1K the number of pilots taken from a data symbol depends on the pilot
pattern. A continual pilot is taken only inside the band-edge limits above
and when it is not a scattered pilot of that symbol, which takes precedence.
Each pattern has its own continual-pilot list in the project's table set,
and the default set of the unit tests is another list again. The table
below gives, for each list, the counts and the data symbols after a restart
that carry the flag with ``CTL_NVSH`` 8, counted from 0, over every
scattered-pilot phase of the first one. They were computed from the table
generator of ``make tables``.

=======  ===========  ==============  ================  ===============
Pattern  ``Dx, Dy``   Pilots in the   Taken per symbol  Flagged symbols
                      table
=======  ===========  ==============  ================  ===============
PP1      3, 4         17              14 to 16          0 to 16 or 17
PP2      6, 2         19              18 or 19          0 to 13
PP3      6, 4         20              18 or 19          0 to 13 or 14
PP4      12, 2        19              17                0 to 15
PP5      12, 4        17              15 or 16          0 to 16
PP6      24, 2        15              13                0 to 19
PP7      24, 4        19              18 or 19          0 to 13
PP8      6, 16        20              18 or 19          0 to 13
Default  6, 2         19              16                0 to 15
=======  ===========  ==============  ================  ===============

The unit tests use the default set (bank 0, list 0 of the table set, which
belongs to no T2 pattern) with ``Dx`` 6 and ``Dy`` 2, so the PP2 row does not
apply to them. Of its 19 continual pilots, carriers 10 and 841 lie outside
the band-edge limits, and carrier 504 (even symbols) or 762 (odd symbols) is a scattered
pilot, so every symbol gives 16. Symbol 15 then starts on 240 pilots and
symbol 16 on 256, and symbols 0 to 15 carry the flag, as
``eq_csi_settle_1k`` requires.

T2 P2 and frame-closing symbols carry no continual pilots, so no symbol of an acquisition frame updates the
estimate, because its data symbols are excluded as above. Every L1 cell of
those frames and every P2 cell of the first locked frame then reads 1.0 with
the flag, and the estimate starts at the first data symbol of the first
locked frame.

For a cell above ``n`` pilots of the first symbol the CSI is biased high by
about ``n / (n - 1)``, which is the price of giving CSI to cells that leave
before the rest of the symbol's pilots have been seen. The table below gives
the mean CSI of the data cells of such a symbol that have an estimate against
the true mean SNR in the unit tests (bank 1), and the share of its data cells
with no estimate.

======================  =====  =====  ==================  ==================
Test                    FFT    SNR    Mean CSI error      No estimate
======================  =====  =====  ==================  ==================
eq_csi_wiener_8k        8K     25 dB  +0.04 dB            1.2 %
eq_csi_wiener_8k_first  8K     25 dB  +0.01 dB            1.2 %
eq_csi_range_40db       8K     40 dB  +0.22 dB            1.2 %
eq_csi_wiener_1k        1K     25 dB  +1.55 dB            5.4 %
======================  =====  =====  ==================  ==================

At 1K a symbol gives 13 to 19 continual pilots, so the running estimate of
its first cells rests on one to three of them. Such a symbol is also marked
in ``eq_stat`` by a variance exponent of -128 with a zero mantissa
(section 7), which no estimate produces.

The residual is formed at s4, squared at s5 and summed at s6, multiplied by
``c`` at s7, and the update is written at s8. The first beat of a symbol
rescales the estimate at s6. Beats are at least three cycles apart, so a
rescale and an update never fall in one cycle. The reciprocal of the
estimate takes it at s7, so in a symbol that began with no estimate every
cell after a continual pilot sees that pilot's update.

3.6 Noise factors
-----------------

The residual at a continual pilot holds the pilot's own noise and the noise
of its channel estimate. With ``A_cp`` the continual-pilot amplitude
(``CFG_ACP``) and ``A_col`` that of the pilots that give the columns
(``CFG_ASP`` in data symbols, ``CFG_AP2`` in P2 symbols), its expectation is

::

    E|Y - H ref|^2 = sigma^2 (1 + (A_cp / A_col)^2 G),   G = sum_t w[p][t]^2 v_t

where ``w[p][t]`` are the Wiener coefficients at the pilot's phase ``p`` and
``v_t`` is the noise gain of the time filter for the column of tap ``t``, in
units of the noise of one observation. In the non-causal filter a column
whose latest observation lies ``m`` symbols back has
``v = (1 - m/Dy)^2 + (m/Dy)^2``, and ``v = 1`` where it is observed in the
symbol itself or held. The causal recursion has ``v = beta / (2 - beta)``
with ``beta = 2^-CFG_ALPHA``, in its steady state, and a larger gain after
its restart at each frame (see the end of this section). P2 symbols have no
time filter, so ``v = 1``.

The noise factor of a bank is ``c = 1 / (1 + (A_cp / A_col)^2 G_mean)``, with
``G_mean`` the mean of ``G`` over the phases and column offsets at which a
continual pilot can lie. In a data symbol these are every phase and offset
except phase 0 at offset 0, where the carrier is a scattered pilot. In a P2
symbol they are phases 1 to ``S - 1``. Band edges are not part of the model.

Each bank carries three factors, unsigned Q1.15, in bits [31:16] of three
of its ``TBL_WIENER`` words, because ``G`` differs between the two time
filters. The symbol's configuration selects the factor at the symbol's first
beat. The table below gives the words and their use.

=================  ============  =========================================================
Word               Factor        Used by
=================  ============  =========================================================
``b * 256``        data          data and DVB-T symbols whose bank has ``CFG_WBANK = b``
                                 and ``CFG_CAUSAL = 0``
``b * 256 + 1``    P2            P2 symbols, which interpolate with bank
                                 ``(CFG_WBANK + 1) mod 8``, in either mode
``b * 256 + 2``    causal data   data and DVB-T symbols whose bank has ``CFG_WBANK = b``
                                 and ``CFG_CAUSAL = 1``
=================  ============  =========================================================

The host computes the factors with the coefficients, for the time filter and
pilot amplitudes that the bank will serve, the causal one with the
``CFG_ALPHA`` that the configuration will use. Because the P2 symbols of
bank ``b`` interpolate with bank ``(b + 1) mod 8``, the P2 factor in word
``b * 256 + 1`` is computed from the coefficients of that next bank. The
project's table set (``dv/model/bol_tables.py``) computes them from the
Q1.14 coefficients and the table set's amplitudes, the data factor for the
non-causal filter with the ``Dy`` named in each image's header and the
causal factor for the steady state of ``CFG_ALPHA`` 2.

The factor also depends on the pilot amplitudes and the time filter of the
configuration, so a bank cannot hold the right factor for every
configuration that selects it. The configuration therefore carries factors
of its own in ``C_CFG_NOISE``: ``NFDATA`` for data and DVB-T symbols and
``NFP2`` for P2 symbols, unsigned Q1.15, computed by the host with the
configuration's amplitudes (``CFG_ACP`` over ``CFG_ASP`` or ``CFG_AP2``), its
``Dy``, ``CFG_CAUSAL`` and ``CFG_ALPHA`` and the coefficients of the bank
that it selects (of the next bank for ``NFP2``). A non-zero field takes
precedence over the bank's factor, and a zero field takes the bank's factor
from the table above, so a host that loads only the Wiener images keeps the
behaviour of the table set. The field is latched with the rest of the
symbol's configuration bank at the symbol's first beat, so it changes
together with the amplitudes it was computed for, by the commit and bank
load of the register specification. Each channel has its own configuration,
so channels that share a broadcast Wiener image can still have different
factors. A field above 1.0 is taken as 1.0.

``bol_eq`` does not acknowledge Wiener accesses and applies no rule of its
own. It takes bits [31:16] of a write to one of these words in the cycle in
which ``chest_wiener_wr`` is high, which is the cycle in which ``bol_chest``
writes the coefficient. Which writes reach ``bol_chest`` is decided by
``bol_csr`` under the in-use rule and the acquisition window of the register
specification (section 5.2), so coefficient and factor are written together
or not at all, also for a broadcast, a bank load during the access and a core
reset. A field above 1.0 (0x8000) is taken as 1.0. The field of every other
Wiener word is ignored. Like the table RAMs, the factors are not reset and
are loaded with their bank. A table read of these words returns the
coefficient, sign-extended, as for every Wiener word, so the factor field
cannot be read back.

Each symbol latches its factor at its first beat, so a factor written while
a stopped channel still has symbols in flight takes effect from the next
symbol, while the coefficients change at once (section 8). A core reset
cut into a Wiener write leaves coefficient and factor both written or both
unchanged, and both keep their values through the reset.

Because the factor shares its word with a coefficient, a host that writes
word ``b * 256`` (or ``+ 1``, ``+ 2``) as a sign-extended coefficient (for example a table restored
by read and write) writes a factor of 0x0000 for a positive tap and 0xFFFF
for a negative one. The first gives a zero variance, so the nominal CSI of
1.0 with the invalid flag, and the second is taken as 1.0, which removes no bias. The unit cannot tell these
from intended values (section 8).

The causal recursion restarts at every frame. In a T2 frame each column
starts from the P2 estimate, with about the noise of one observation, and its
first observation is taken against that estimate, so the column reaches the
steady state only after several observations. The noise gain of a T2 column
observed ``n`` times since the restart is taken as

::

    v(n) = v_s + (1 - v_s) q^n,   v_s = beta / (2 - beta),   q = (1 - beta)^2

In a DVB-T frame there is no P2 estimate, and the first observation loads
the column (channel estimator specification, section 3.3). The column then
has the noise of one observation, ``v(0)``, so a DVB-T column observed ``n``
times has ``v(n - 1)``, one observation fewer in the formula than in T2.

Data symbol ``d`` of the frame (``d = 0`` for the first, the symbol number
less ``CFG_NP2``) has observed ``r`` of its ``Dy`` column phases ``m + 1``
times and the others ``m`` times, with ``d + 1 = m Dy + r``. A DVB-T symbol
(type 4) takes ``d + 1 - Dy = m Dy + r`` instead, so that each phase counts
one observation fewer. Until every phase has been observed, that is for
``d`` below ``Dy - 1``, the phases not yet observed pass the previous
frame's estimate (channel estimator specification, section 3.3), and the
symbol takes the count 0 of symbol ``Dy - 1``, as if each phase had been
observed once. The held estimate has at most the noise of one observation
once the previous frame observed the column, so the factor of these symbols
is conservative. In the first frame after a start, drop or restart those
phases hold no estimate, which the count does not model. Averaged over
the phases, the noise gain exceeds the steady state by ``X`` steady states,
and the factor of the symbol is corrected from the base factor ``c`` (the
bank's causal factor, or ``NFDATA`` where it is set) as below.

::

    X   = 2 (2^CFG_ALPHA - 1) q^m (1 - (r / Dy) (1 - q))
    c_d = c / (1 + (1 - c) X)

``bol_eq_nf`` forms ``q^m`` by squaring and multiplying, one bit of ``m`` a
cycle over 13 cycles, in Q1.17 with truncation, then ``c_d`` with the
reciprocal of section 3.3. The factor is in place 27 cycles after the
symbol's first beat is accepted. The first continual pilot that can update
the estimate lies at carrier ``3 S`` or above, so with ``S`` 3 it reaches
s6 no earlier than 35 cycles after the first beat, and the bound checker
asserts that no continual pilot reaches s6 before its symbol's factor.
``CFG_DY`` must be a power of two, as in the channel estimator. Every other
symbol has its base factor in place two cycles after its first beat. By the
formula, for bank 1 and ``CFG_ALPHA`` 2 the residual of the first data
symbol of a frame exceeds the steady state by 1.3 dB, and the mean over a
frame of 16 data symbols by 0.34 dB with ``Dy`` 2 and 0.65 dB with ``Dy``
4, which the steady-state factor alone leaves in the CSI.

P2 symbols carry no continual pilots and take no factor. Their CSI uses the
estimate of the data symbols before them, which the data factor has already
reduced to the noise of the cell, and the noise of a P2 cell is that of a
data cell, so a P2 symbol needs no factor of its own in either mode.

The factors of the 6-carrier image, used at 1K and 8K, are listed below,
with the bias in dB that each removes. The P2 factor of bank ``b`` is that of
the coefficients of bank ``(b + 1) mod 8``.

====  ================  ================
Bank  Data factor       P2 factor
====  ================  ================
0     0.8010 (0.96 dB)  0.5633 (2.49 dB)
1     0.7129 (1.47 dB)  0.4815 (3.17 dB)
2     0.6456 (1.90 dB)  0.4391 (3.57 dB)
3     0.6053 (2.18 dB)  0.4226 (3.74 dB)
4     0.5899 (2.29 dB)  0.4380 (3.59 dB)
5     0.6040 (2.19 dB)  0.4696 (3.28 dB)
6     0.6319 (1.99 dB)  0.5079 (2.94 dB)
7     0.6639 (1.78 dB)  0.6793 (1.68 dB)
====  ================  ================

3.7 CSI
-------

CSI is the estimated signal-to-noise ratio of the cell: the power of the
wanted signal of a unit-power constellation point over the noise power, as a
linear ratio, not in dB. For a cell ``Y = H x + n`` with ``E|x|^2 = 1`` and
``E|n|^2 = sigma^2`` it is

::

    CSI = |H|^2 2^(2 e_h) / (sigma^2 2^(2 e_c))

with ``H`` the channel estimate of the cell (in an Alamouti pair the
combined denominator ``|H_A|^2 + |H2_B|^2``) and ``sigma^2`` the corrected
noise variance of section 3.5, both in squared FFT output units. ``eq_csi``
holds CSI as an IEEE 754 binary16 number with the sign bit zero (interface
specification, section 3.1). A floating-point field is used because a
fixed-point 16-bit field cannot hold both the resolution needed near 0 dB
and the range above the 40 dB of a noiseless channel, where the peaks of a
frequency-selective channel lie several dB higher.

The product ``P = mant_H * r_sigma`` of the two Q1.17 mantissas (18 by 18
bits, Q2.34) lies in (0.5, 2), so its leading one is bit 34 or bit 33 and no
variable shift is needed. With ``L`` that position and
``d = s_sigma - s_H - 2 (e_h - e_c)``, CSI is ``P 2^(-34)`` times
``2^(12 - d)``, and the binary16 exponent is ``E = L - 7 - d``. The ten bits
below the leading one are rounded to nearest (half up) into the fraction,
and a carry out of the fraction increments ``E``. The product and ``d`` are
registered at s15, the leading one is taken and the rounding term added at
s16, the carry is folded into the exponent at s17, and the range is applied
at s18, the last stage:

* a zero variance, where no continual pilot has been taken or the noise
  factor is zero, gives the nominal 1.0 (0x3C00) and sets the CSI-invalid
  flag, ahead of the rules below (section 3.5);
* ``E`` of 31 or more saturates to 0x7BFF (65,504) and sets the CSI-invalid
  flag;
* ``E`` of 0 or less gives 0x0000, a valid CSI below 2^-14;
* a zero channel estimate gives 0x0000, valid;
* every cell of a symbol that began with no estimate, or with an estimate of
  fewer than ``2^CTL_NVSH`` continual pilots, sets the CSI-invalid flag and
  keeps its value (section 3.5);
* every cell of a symbol that arrives with ``ce_gap`` sets the CSI-invalid
  flag and reads 0x0000. ``ce_gap`` is taken at the first beat and kept per
  symbol parity beside the tag;
* every cell with ``eq_split`` (section 3.2) sets the CSI-invalid flag and
  reads 0x0000.

The tracking flag of the symbol is sampled when the beat is at s7, where the
reciprocal takes the estimate, and travels with it to s18.

The flag leaves with the beat as ``eq_csi_invalid``, and ``bol_cell`` places
it in bit 40 of the cell tag. Pilots, TPS and P2 cells get CSI by the same
formula, which does not include a pilot's boost.

Averaged over the data cells of a symbol, ``10 log10`` of the mean CSI is
the mean per-cell SNR ``|H_k|^2 / sigma^2`` of the channel, to the accuracy
of the noise estimate. The estimate's own noise adds ``G sigma^2 / A_col^2``
to ``|H|^2`` on average, which is below 0.01 dB at 25 dB SNR. The estimate
itself is a random variable whose spread depends on the number of continual
pilots taken. With ``CTL_NVSH`` 8, bank 1 and 25 dB, the mean CSI of the data
cells of symbols 3 to 8 after a restart lay between the 5 % and 95 % points
given below, over 20 seeds of the float receiver, which the RTL follows cell
by cell within the CSI bound of section 4.

=====  ==================  ============================  =======================
FFT    Continual pilots    Mean CSI error, symbols 3-8   Measured by
=====  ==================  ============================  =======================
8K     134 or 135          -0.19 to +0.13 dB             eq_csi_wiener_8k
1K     16                  -0.75 to +1.02 dB             eq_csi_wiener_1k
=====  ==================  ============================  =======================

A single symbol spreads further, and most in the first symbols after a
restart, when the estimate rests on few pilots and its cells are marked
(section 3.5). From pilot ``2^CTL_NVSH`` on
the estimate is a running average whose weights sum as about
``2^(CTL_NVSH + 1)`` independent pilots, so ``CTL_NVSH`` must be 8 or more
for the accuracy above. With ``CTL_NVSH`` 4 (about one symbol at 1K) the
standard deviation of the estimate is 0.8 dB, with 8 it is 0.2 dB, before
the correlation of neighbouring residuals through shared columns is
counted. Every P2 symbol of a frame takes the one estimate left by the last
data symbol before it, so the mean CSI of the P2 symbols of a frame is one
draw of that spread. A symbol that follows no
continual pilot at all is marked in ``eq_stat`` (section 3.5).

The noise term also holds the interpolation error of the channel estimate
at the continual pilots, which the factor does not remove. On a channel
whose delay spread lies near the limit of the bank the mean CSI therefore
lies below ``|H_k|^2 / sigma^2``. At a nominal channel SNR of 25 dB the mean
CSI of the data cells of a whole frame is 24.5 dB in AWGN
(``make test TEST=t2_awgn_1k``, frames 3 and 4) and 23.0 to 23.9 dB with a
0 dB echo at 32 samples, at the edge of bank 1
(``make test TEST=t2_mer_echo_1k``, frames 5 and 6), read from the cell
files of those runs. The mean per-cell SNR of the data cells lies below the
nominal figure by the share of the boosted pilots in the signal power.

The causal recursion adds a lag error of its own. A column follows a drift
of the channel about ``(2^CFG_ALPHA - 1) Dy`` symbols late, so a residual
sampling drift turns into a phase slope of the estimate across the band,
which the continual-pilot residuals count as noise. In ``make test
TEST=csi_causal_1k FFT=1K SEED=61`` the timing loop started 3 ppm off at
lock. Read from the cell and transmit files of that run, the slope error of
the delivered data cells grew to 55 mrad at the band edge over the first
locked frame. At the end of that frame their estimate error was about 0.4 of
the noise, against 0.07 with the fitted slope removed. The residual of a continual pilot holds
that error times ``A_cp^2``, so the mean CSI of that frame lay 1.3 to 2.0 dB
low, and the running average carried the error into the next frame and its
P2 symbols. The non-causal filter interpolates between observations on both
sides of the symbol and follows a linear drift without lag.

3.8 MER
-------

Each equalized cell of a data, FC or DVB-T symbol gives an error when four
conditions hold. The symbol's configuration bank has ``CFG_LDATA`` non-zero
(and, for a DVB-T symbol, ``JT_NOPHASE`` is clear), its generation is the
channel's current one at s12, ``ctl_out_en`` was high at its first beat, and
``ce_gap`` was low at its first beat. Other symbols neither enter the table
nor count towards the period. A symbol marked by ``ce_gap`` is equalized with
a zero column, so its errors would read near unit power on every carrier of
that column. Its ``ce_gap`` is kept per symbol parity (section 3.7) and
compared at s12. The symbols of the acquisition configuration are
equalized before the pilot pattern, constellation and synchronization are
final, and ``bol_cell`` never delivers them. Symbols of the old generation
that drain after a restart would otherwise fill the sets that the restart
cleared. A T2 channel held in WAIT_L1 for the FEF phase equalizes symbols of
a full configuration with ``ctl_out_en`` low, and ``bol_cell`` refuses them
by the same signal, which it samples at the same symbol's first beat at
least 20 cycles later. A beat that is between s12 and m3 when
``ctl_restart`` is high is dropped from the period as well.

Three cases remain in which a counted symbol does not leave. ``ctl_out_en``
rises a few cycles after a frame start, long before the first symbol of that
frame reaches the unit, but when it falls (a loss of lock or a stop) a
symbol between the two samples is counted and refused. The symbols of a
DVB-T partial frame (interface specification, section 3.2.1) that arrive
with ``ce_gap`` low are counted, because the partial range is decided by ``bol_cell`` from ``gi_part_start``
pulses that can arrive after the symbol has passed the unit. A symbol of a
frame before the first locked frame whose bank already holds the full
configuration, and which reaches the unit after ``ctl_out_en`` rose, is
counted, and ``bol_cell`` refuses it by its frame number (cell mapper
specification, section 3.1). All three are listed in the known issues.

A data cell is decided on the square grid of ``CFG_CONST`` with unit average
power, per axis, by scaling with the square root of the grid energy (Q4.8)
and taking the nearest odd level clipped to the outermost one. The decision
point is the level times one grid step in Q3.12. A pilot's error is taken against
``ce_ref`` (rounded from Q2.14 to Q3.12). TPS, RT and NULL carriers give zero
error but are still written. P2 symbols are not counted.

The energy ``(e_re^2 + e_im^2) / 2^8`` (unit power = 2^16), rounded to
nearest, is added to word
``k`` of a ``K_max`` by 32-bit accumulator set, saturating. There are two such
sets. One accumulates the period in progress while the other holds the last
complete period, and table reads see only the complete one, so every reading
covers exactly one whole period. The first counted symbol after a reset or
restart opens a period. A period closes with the last beat of its
``CTL_MERN``-th counted symbol (zero counts as one). ``CTL_MERN`` is sampled at
each symbol's last beat, so a new value also ends a period already longer than
it. The first symbol of every period writes instead of adding, and so does a
carrier above the highest carrier written in the period, so a set needs no
clearing pass. The read of carrier ``k`` and the write of the previous
carrier are two cycles apart and beats are three cycles apart, so there is
no read-after-write hazard.

The sets swap in the cycle after the last beat of a period is written
(stage m5). The set that accumulated it becomes the complete set, with its
highest written carrier and its symbol count, and the next counted symbol
writes into the other set. The next beat reaches its read at m3 no earlier
than one cycle after the swap, because beats are three cycles apart. The
datapath and the table bus therefore never address the same set in one cycle,
and a table read needs no free datapath cycle. A table read selects its set
in its first RAM cycle, so a read that meets the swap returns the word of the
period that was complete when it started.

The period word, word ``2^MAX_FFT_LOG2 - 1`` of ``TBL_MER``, lies above every
carrier and describes the complete set. Its fields are listed below.

=========  ====================================================================
Bits       Field
=========  ====================================================================
[15:0]     periods completed since reset or restart, wrapping at 65,536; zero
           while no period has completed
[31:16]    counted symbols in the complete period
=========  ====================================================================

The MER of carrier ``k`` is ``10 log10(n * 2^16 / word)`` dB against unit
signal power, with ``n`` the symbol count of the period word. A carrier not
written in the complete period reads zero, and so does every carrier while
no period has completed. A restart clears the period in progress and the
complete set, so readings start again with the first period that completes
after it. Firmware reads the period word, then the carriers, then the period
word again. When the two period words are equal every carrier word belongs to
that period. When they differ a swap fell between the reads, and firmware
reads the carriers again. Bits [31:24] of ``eq_stat`` carry bits [7:0] of the
same period count, so firmware can time the reading after a swap.

4 Fixed-Point Table
===================

The quantization points and their measured contribution are listed below.
"Float" is a floating-point receiver on the same quantized inputs.

=====================  ========  ==========  ==========  ===================================  ======================
Point                  Width     Rounding    Saturation  Contribution                         Measured by
=====================  ========  ==========  ==========  ===================================  ======================
``|H|^2`` mantissa     Q1.17     truncation  none        included in the reciprocal figure    eq_recip
Reciprocal             Q1.17     truncation  clamp 1.0   max relative 1.35e-5 (2^-16.2)       eq_recip
``Y conj(H)`` scaled   21 bits   nearest     yes         included in the cell figure          eq_cells_64qam_1k
MISO ``|H|^2`` sum     32 bits   none        yes         -76.2 dB of unit power rms, peak     eq_miso_16qam
                                                         2.83 LSB, CSI 0.001 % beyond output
                                                         rounding
Equalized cell         Q3.12     nearest     yes         -78.6 dB of unit power rms, peak     eq_cells_64qam_1k
                                                         1.75 LSB (1K), -74.9 dB and 3.07
                                                         LSB (8K)                             eq_cells_16qam_8k
Pilot residual         20 bits   nearest     yes         modelled in the float receiver,      eq_cells_256qam_rand
                                                         variance within 0.001 dB
Noise factor           Q1.15     nearest     clamp 1.0   rounded by the host, absolute 2^-16  eq_csi_wiener_8k
                                                         (relative 2^-14.8 at 0.4226)
Causal factor steps    Q1.17     truncation  none        CSI max relative 4.9e-4, variance    eq_csi_causal_8k
                                                         0.000 dB from the float receiver
Causal factor          Q1.15     nearest     none        included above                       eq_csi_causal_8k
Corrected power        52 bits   truncation  yes         included in the variance figure      eq_cells_256qam_rand
Noise variance         52 bits   truncation  yes         included above                       eq_cells_256qam_rand
CSI                    binary16  nearest     65,504      max relative 5.0e-4, the rounding    eq_csi_range_40db
                                                           of 2^-11 (4.9e-4) included
Decision scale         Q4.8      truncation  none        in the MER figure                    eq_cells_256qam_rand
Error energy           2^-16     nearest     none        median 0.03 dB, max 0.22 dB per      eq_cells_256qam_rand
                                                         carrier (256QAM, 32 dB); median
                                                         0.03 dB at 40 dB                     eq_csi_range_40db
MER word               32 bits   none        yes         not measured at saturation           not measured
=====================  ========  ==========  ==========  ===================================  ======================

The figures are printed by the tests and run with ``make test TEST=<name>``.
The test thresholds are the unit's own: cell error below -66 dB rms and
4 LSB peak, CSI within 2^-11 plus 0.2 % relative, with 1.0 (0x3C00) and the
invalid flag exactly where no estimate exists and 0x7BFF with the flag exactly above
the range, noise variance within 0.1 dB,
per-carrier MER median within 0.1 dB, the reciprocal within 2^-16, and the
mean CSI of the data cells within 0.3 dB of the true mean SNR. In the tests
with further seeds of the float receiver (``--model-seeds``) the last limit
applies both to the RTL's own seed and to the mean over those seeds. One
draw of the estimate spreads by about 0.2 dB at 8K, so the RTL's own seed of
``eq_csi_wiener_b3_rand`` misses the limit (-0.35 dB) and is listed in the
known issues.

5 Tests
=======

The tests are listed below. Each runs the same NumPy stimulus (scattered
pilots of the project table set, continual pilots, a three-path channel,
noise, a channel estimate with its own noise, a block exponent changing every
symbol, a zero estimate, a deep fade and an over-range cell) three times: with
random input gaps, random output ready and table reads in traffic; cut by a
reset in mid-traffic; and from the first cycle after that reset with input
always valid and output always ready. Before the first stream the testbench
writes the data, P2 and causal noise factors of all eight banks over the
table bus with the Wiener write strobe, each with a factor that would fail
the CSI check. With
``CTL_RUN`` set, as in the acquisition window, it then writes the factors of
the banks in use with the test's values, which must be taken, and once more
without the strobe, which must change nothing. The variance exponent of
``eq_stat`` must read -128 in the first symbol of each stream after a reset
and a value in every later symbol.

The ``eq_csi_wiener`` tests replace the estimate by the one that the channel
estimator forms (least-squares columns every 6 carriers, linear time
interpolation with ``Dy`` 2, the bank's Q1.14 Wiener taps with the band-edge
rule), take the factor from the project's table set, and compare the mean
CSI of the data cells of symbols 3 to 8 with the mean of ``|H_k|^2 / sigma^2``
of the true channel and noise, an independent float computation. The symbol
gain is constant in these tests.

==========================  ========================================================
Test                        Checks
==========================  ========================================================
eq_recip                    32 leading-one positions by 8,192 mantissas, zero input
eq_recip_vl                 the same under Verilator
eq_cells_64qam_1k           1K, 64QAM, 25 dB; cells, CSI, variance, MER table,
                            table reads in traffic, throughput
eq_cells_256qam_rand        256QAM, 32 dB, random initial state of every flop
eq_cells_qpsk_low           QPSK, 10 dB
eq_cells_16qam_8k           8K, 16QAM, 20 dB, four symbols
eq_cells_64qam_vl           64QAM under Verilator
eq_miso_16qam               MISO, 16QAM, 22 dB, a second channel; a run of nine
                            pilots after a first cell (pair split and marked) and
                            of six (paired)
eq_miso_256qam_rand         MISO, 256QAM, 30 dB, random initial state
eq_miso_split               MISO, 16QAM, 22 dB; runs of 7, 8, 40 and 6 pilots after
                            the first cell of a pair, the first three split and
                            erased, the last paired; every pair is sent as a pair
eq_miso_gap_limit           MISO, 16QAM, 22 dB; runs of 5, 6, 7, 8, 6, 7 and 12
                            pilots after the first cell of a pair, with and
                            without output backpressure; the runs of 5 and 6
                            combined, the others erased
eq_csi_wiener_8k            8K, 64QAM, 25 dB, bank 1, ``CTL_NVSH`` 8; mean CSI of
                            symbols 3 to 8 +0.09 dB from the true SNR, over 20
                            further seeds -0.01 dB (5 % to 95 %: -0.19 to +0.13)
eq_csi_wiener_b3_rand       as above with bank 3 and a random initial state;
                            -0.35 dB on its seed, over 20 seeds -0.12 dB (-0.25
                            to +0.08)
eq_csi_wiener_8k_first      as eq_csi_wiener_8k from symbol 1, right after the
                            reset; -0.20 dB, over 20 seeds +0.00 dB (-0.22 to
                            +0.20)
eq_csi_wiener_1k            1K, 16 continual pilots a symbol, otherwise as
                            eq_csi_wiener_8k; over 20 seeds +0.04 dB (-0.75 to
                            +1.02), half of the seeds beyond 0.3 dB
eq_csi_causal_8k            as eq_csi_wiener_8k with the causal time filter
                            (``CFG_ALPHA`` 2), restarted at symbol 0 from an
                            estimate with the noise of one observation as at a
                            frame start, and its factor in word ``b * 256 + 2``,
                            the non-causal factor in word ``b * 256``; each
                            symbol's factor corrected as in section 3.6;
                            -0.24 dB on its seed, over 20 seeds -0.08 dB (-0.27
                            to +0.24)
eq_csi_causal_dvbt_8k       as eq_csi_causal_8k with DVB-T data symbols (type 4)
                            and ``Dy`` 4, the first observation of each column
                            loading it; columns not yet observed keep the seed of
                            one observation, where the estimator holds none;
                            -0.29 dB on its seed, over 20 seeds -0.06 dB (-0.31
                            to +0.18). With the T2 count it gave -0.72 dB, CSI
                            10.8 % from the float receiver and the variance
                            0.44 dB high
eq_csi_settle_1k            as eq_csi_wiener_1k with 20 symbols; every cell of a
                            symbol whose first beat finds fewer than 256
                            continual pilots must carry the CSI-invalid flag
                            (symbols 0 to 15), and the mean CSI of symbols 15 to
                            19 must lie within 0.5 dB of the true SNR, on its
                            seed and over 20 further seeds of the float receiver
eq_csi_settle_1k_move       as eq_csi_settle_1k with 22 symbols and the window
                            offset moved from symbol 2, which restarts the
                            estimate; symbols 0 to 17 must carry the flag and
                            no later one, and the mean CSI of symbols 17 to 21
                            must lie within 0.5 dB of the true SNR; +0.08 dB on
                            its seed, over 20 seeds +0.09 dB
eq_csi_window_move          as eq_csi_wiener_1k with the window offset moved by 24
                            samples from symbol 2, after one symbol with an
                            estimate (``Dy`` 2, limit 3), so the estimate
                            restarts there
eq_csi_window_move_late     as eq_csi_window_move with the move at symbol 4, after
                            three symbols with an estimate, so the average runs on
eq_csi_gap_1k               as eq_csi_wiener_1k with ``ce_gap`` set on symbol 4:
                            all 853 of its cells marked CSI-invalid with a CSI
                            of zero, the noise estimate left to the other
                            symbols, and the MER table and period word those of
                            the other eight symbols alone
eq_csi_amp_ratio_8k         as eq_csi_wiener_8k with continual pilots at twice the
                            scattered-pilot amplitude (2/3 and 4/3) and the factor
                            for that ratio in ``C_CFG_NOISE``; the bank holds the
                            factor for a ratio of 1
eq_csi_range_40db           as eq_csi_wiener_8k at 40 dB; no data cell above the
                            range, mean CSI of symbols 3 to 8 -0.03 dB from the
                            true SNR, per-carrier MER median within 0.03 dB
eq_csi_p2_16qam             16QAM, 22 dB, symbol 2 a P2 symbol, which takes the P2
                            factor of bank ``(CFG_WBANK + 1) mod 8``
eq_factor_clamp             the data factor written as 0xFFFF, a sign-extended
                            negative coefficient, must act as 1.0
eq_mer_snapshot             64QAM, 13 symbols, MER periods of 2 symbols, table reads
                            in traffic at most 3 cycles apart, each carrier read
                            between two reads of the period word; at least one
                            read must span a swap and one meet the swap cycle;
                            a restart must leave every word reading zero
eq_restart_drain            64QAM, 6 symbols, MER periods of 2 symbols; a fourth
                            stream sends symbols 0 to 2 with the old generation,
                            restarts in the middle of symbol 1 and lets the old
                            generation run to the end of symbol 2, then sends the
                            stimulus with the new generation. Every new-generation
                            cell must equal stream A, the first new symbol must be
                            marked invalid and read -128 in ``eq_stat``, and the
                            MER set and period word must hold new symbols only
eq_dvbt_unconfirmed         1K DVB-T, 64QAM, 25 dB, 8 symbols; the first three carry
                            ``JT_NOPHASE`` and channel estimates turned by 60
                            degrees, as estimates made with the wrong pilots; they
                            must leave the noise estimate and the MER table alone
                            (variance -0.000 dB from the float receiver, against
                            +23.4 dB when they update it)
==========================  ========================================================

In every MISO test each pair as the transmitters sent it must leave either
combined, within 4 LSB of the formula of section 3.2 on the unit's inputs,
or with both cells erased (split and CSI-invalid flags, CSI of zero). In
``eq_miso_gap_limit`` 2,394 pairs of each stream were combined and 4 were
erased.

In every test each table read in traffic is placed between two reads of the
period word. Its value must equal, exactly, the word of the period that
either read names, computed in integers from the cells that the unit
delivered (zero while no period has completed), and the final table must be
the last complete period. After the first stream the testbench pulses the
restart input and reads the period word and every seventh carrier, which
must all read zero. In ``eq_mer_snapshot`` (``make test
TEST=eq_mer_snapshot``) 2,740 reads saw periods 1 to 6, four of them
spanned a swap and two had their RAM cycle in the swap cycle.

The longest wait of a table read measured was 4 cycles (limit
``TBL_WAIT_MAX``, 64). The bound checker ``eq_chk`` asserts that an output beat holds until
taken, that beats enter the pipeline at least three cycles apart, that the
input queue and the FIFO never overflow, that a table access waits at most ``TBL_WAIT_MAX`` cycles, that
``tbl_ack`` is one cycle long, that ``tbl_rdata`` is zero outside an ack,
that ``eq_split`` is set only on data cells and only with the CSI-invalid
flag and a CSI of zero, that an A leaves the queue
unpaired only from a full queue and marked, that a MER set swap never falls
in the cycle of a beat's accumulator read, that each swap advances the
period count by one, that no beat of a symbol marked by ``ce_gap`` is counted
for MER, that no continual pilot reaches the noise update before
its symbol's factor is written, and that no symbol starts while a factor is
being computed.

At the top level, ``make test TEST=mer_carrier_1k`` reads ``TBL_MER``
right after the third period of 16 symbols has ended, and again after the
first symbol of the fourth, which must return the same words.
``make test SUITE=full TEST=mer_carrier_open_1k`` reads it inside a period of 8
symbols. Both compare the last complete period with the cells that left in
it. On the carriers that are data in every symbol, the median of table MER
minus the MER of those cells was +0.000 dB (``mer_carrier_1k``) and
-0.000 dB (``mer_carrier_open_1k``). Accumulator saturation is not tested.

6 Synthesis
===========

At the slow corner with the 2.5 ns clock (``make synth-unit UNIT=eq``,
``MAX_FFT_LOG2 = 15``) the unit took 39,835 cells and 7,223 registers,
52,797 um^2 without the macros. The layout estimate meets the clock with
41 ps to spare. Before repair, with ideal clocks, the worst path runs from
the leading-one position of the ``|H|^2`` reciprocal to the scaled
``Y conj(H)`` (``zs_re_s10``, now in ``u_cell``) at -167 ps. The product of the residual power
and the noise factor (ending at ``u_nv.rsq_s7``) is at -72 ps before repair.
The accumulators took 14 ``fakeram7_2048x39`` macros. The second accumulator
set of section 3.8 doubles that to 28, and the unit has not been
synthesized with it.

With ``bol_eq_nf`` the same run took 48,002 cells and 8,066 registers, and
the layout estimate meets the clock with 33 ps to spare. Before repair the
worst path of ``bol_eq_nf`` runs from the symbol's tag to ``share_q`` at
-229 ps, within the -284 ps of the unit's worst path (the noise update
gain to ``nv_q``). The area of this run was not split by block.

The full-size synthesis (``make synth``) found the CSI rounding, then a
rounding add and a variable shift in one stage, 343 ps short of the clock
before repair. The add and the shift now take a stage each (section 3.7),
which adds one stage to the pipeline.

The release build (``MAX_FFT_LOG2`` = 13) was laid out with ``make pnr-unit
UNIT=eq`` on commit ``54ca3fe``. It took 48,158 cells, met setup by 156 ps
and hold by 31 ps at the slow corner and by 863 ps and 11 ps at the fast
corner, with every net routed and no router DRC violation, and its routed
netlist was proved equal to the RTL. The unit is synthesized without the
rewrites that are hardest to prove, because the squarer of the noise
factor (``base_q``) kept the check from ending within its budget
(implementation document, section 4.4).

With the CSI mark of estimates of fewer than ``2^CTL_NVSH`` pilots (section
3.5) ``make synth-unit UNIT=eq`` took 49,041 cells, 8,130 registers and
101,037 um^2 with the macros, and the layout estimate meets the clock with
63 ps to spare. The same run without the mark took 48,784 cells, 8,129
registers and 101,011 um^2, with 54 ps to spare. Before repair the worst
path of both runs is the noise update gain to ``nv_q`` (-300 and -282 ps).
The release build with the mark was laid out on commit ``735551a``
(implementation document, section 4.4), where it took 48,334 cells, met
setup by 194 ps at the slow corner and was proved equal to its RTL.

7 Status Word
=============

The fields of ``eq_stat`` are listed below.

=========  ======================================================================
Bits       Field
=========  ======================================================================
[15:0]     noise variance mantissa, unsigned, top 16 bits of the normalized value
[23:16]    noise variance exponent, signed: variance = mantissa * 2^exponent in
           squared FFT output units, taken at the first beat of the last symbol;
           -128 with a zero mantissa when no continual pilot had been taken
           since reset or restart before that symbol
[31:24]    MER periods completed, bits [7:0] of the period word count, wraps
[63:32]    error energy of the last counted symbol, unit power = 2^16, saturating
=========  ======================================================================

8 Limitations
=============

The noise variance and CSI have the limitations below. Each is a case that
the unit handles as described, not as the interface would suggest.

* P2 and frame-closing symbols of the standard carry no continual pilots, but
  the classifier marks every carrier with the CP flag as a continual pilot in
  every symbol type (architecture, section 11.9). With a carrier-flag table
  laid out as in the standard, CP positions off the P2 pilot grid then carry
  L1 cells in P2, and their residual ``H (x_L1 - ref)`` is taken as noise,
  which puts the CSI of P2 and following data cells near 0 dB for about
  ``2^CTL_NVSH`` pilots. The project's table set has CPs in P2, so the P2
  factor and eq_csi_p2_16qam describe a case that the standard does not
  contain. With the classifier corrected, no noise sample exists in
  acquisition, and the L1 cells of acquisition carry the no-estimate CSI.
* The causal correction of section 3.6 takes the restart as the noise of
  one observation. A T2 frame restarts from the P2 estimate, whose noise at
  the columns is ``sum_t w[0][t]^2 (A_sp / A_p2)^2`` of the P2 bank (1.02
  observations for bank 2 of the 6-carrier image with the table set's
  amplitudes), so the correction holds only as far as that sum is near one. An epoch that starts inside a frame after
  a dropped symbol is not modelled, and its symbols take the correction of
  their index in the frame. The correction was run in the unit test with
  ``Dy`` 2 in T2 and ``Dy`` 4 in DVB-T; ``CFG_ALPHA`` 3 was run in the unit's
  float receiver alone.
* The first ``Dy - 1`` symbols of a DVB-T frame in causal mode take the
  factor of symbol ``Dy - 1``. Their columns of the phases not yet observed
  hold no estimate, so no factor makes their noise estimate right, and
  ``eq_csi_causal_dvbt_8k`` gives those columns the noise of one observation
  instead.
* The factor depends on ``(A_cp / A_col)^2``, ``Dy``, ``CFG_CAUSAL`` and
  ``CFG_ALPHA`` of the configuration. A bank's factor serves only the
  configurations it was computed for. With continual pilots at twice the
  scattered-pilot amplitude, the ratio of the standard's 8K shape, a factor
  computed for a ratio of 1 leaves CSI 2.6 dB low (``eq_csi_amp_ratio_8k``
  run with the bank factor alone). Such configurations must carry their own
  factors in ``C_CFG_NOISE``. The firmware stand-in of the top-level
  testbench leaves ``C_CFG_NOISE`` at zero, so the top-level tests run on the
  bank factors.
* ``G_mean`` averages over every phase and offset. In DVB-T 2K and 8K every
  continual pilot lies at phase 0 of a ``Dx`` 3 column, so the true ``G`` of
  a bank differs from the mean (about 0.48 dB of CSI for a bank with an
  own-column weight of 0.99).
* In MISO the residual of a continual pilot is formed with the channel of
  its own sign class, which ``bol_chest`` interpolates from four columns at
  twice the spacing. The noise factor ``G`` of a MISO bank is that of these
  four taps, which the host must compute for the bank. No MISO factor was
  computed or run, and the MISO images of the table set carry the
  non-causal factor in the causal word as well.
* An A whose B arrives seven or more beats later (a run of non-data carriers
  that fills the input queue) is equalized as SISO, and so is its B. Both
  cells are wrong and leave erased (section 3.2). Their SISO error still
  enters the MER table.
* The first-frame P2 MER of t2_awgn_1k (20.30 dB against 23.53 dB for the
  float receiver) is attributed only in part, 0.45 dB to the acquisition
  bank (chest specification, section 3.4). The two noise-gain figures given
  there (0.96 and 0.74) do not follow from the P2 factors of section 3.6 with
  one amplitude ratio, so the two definitions of ``G`` differ by at least
  1 %.
* The factor removes the noise of the estimate, so in AWGN the mean CSI is
  the channel SNR, above the post-equalization SNR that MER measures by
  ``10 log10(1 + G / A_col^2)`` (about 0.9 dB for ``G`` 0.4 and ``A_col``
  4/3). Under delay spread the interpolation error enters the residual and
  CSI lies below the channel SNR (23.0 to 23.9 dB against 24.5 dB with a
  0 dB echo at 32 samples, section 3.7), so it is neither figure. With
  ``make test SUITE=full TEST=csi_echo_1k`` (0 dB echo at 32 samples, at the
  edge of the span of bank 1, 25 dB) the mean CSI lies 0.41 dB (P2) and
  0.66 dB (data) below the mean per-cell SNR of the channel, against the
  0.5 dB of the verification specification. On an earlier RTL the data
  figure held the second data symbol after lock at -13.4 dB. That symbol
  and the first are windowed from the P1 timing, whose paths lie partly
  outside bank 1, so their own estimate and cells are poor as well, and the
  CSI of the second rests on the residuals of the first. The restart of section 3.5 drops
  both from the average. The rest is the interpolation error of bank 1
  (known issues, section 1). The interpolation error of a static channel is
  the same in every symbol, so it would cancel in the difference of the
  residuals at one continual pilot in consecutive symbols, with a factor
  computed for that difference. Such an estimate needs a store of one
  residual per continual pilot and is not built.
* In a symbol that starts with no estimate (section 3.5) every cell carries
  the invalid flag, the cells below the first continual pilot with the
  nominal CSI of 1.0 and the later ones with the running estimate of the
  symbol's own pilots. A decoder that weights the copies of a bit by CSI
  therefore weights the first cells as if at 0 dB, whatever the channel. No
  low-SNR test of the first L1 decode after a restart was run.
* The restart at a window move (section 3.5) takes the first window request
  to arrive within ``a + 2`` symbols with an estimate. A request that the
  scheduler delays past that bound leaves the early residuals in the
  average, and a second move within it restarts the estimate again. Only
  ``Dy`` 2, and causal mode at ``Dy`` 2 and 4, ran at the top level.
* Only that first symbol is marked. The next symbols rest on the pilots of
  one to three symbols at 1K and spread further than the accuracy of
  section 3.7 without a mark.
* The pilot-residual rounding is copied by the unit's float model, so its
  contribution is not measured against an unrounded receiver.
* A restart frees the non-current configuration bank while symbols of the
  old generation may still be in flight (chest specification, section 7).
  An acquisition commit can load that bank at once, and those symbols then
  take the factor of the new bank's ``CFG_WBANK``. They update neither the
  estimate nor the MER sets (sections 3.5 and 3.8), and ``bol_cell`` drops
  them, so the wrong factor reaches no output.
* A stopped channel may take Wiener writes while symbols are still in flight.
  Their coefficients change at once and their factor at the next symbol.
* A factor written as a sign-extended coefficient is 0x0000 or 0xFFFF
  (section 3.6). Zero gives a zero variance, so every cell then reads the
  nominal CSI of 1.0 with the invalid flag. The factor cannot be read back.
* The symbols of a DVB-T partial frame that arrive with ``ce_gap`` low are
  counted in the MER period and update the noise estimate, but ``bol_cell``
  drops them (section 3.8).
* The noise estimate also takes the symbols held in WAIT_L1 with
  ``ctl_out_en`` low, whose pilot pattern is that of the loaded
  configuration, so CSI of the first locked symbols rests on them.
