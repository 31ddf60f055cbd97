==========================================
bol_chest Channel Estimator and Data Delay
==========================================

1 Function
==========

``bol_chest`` estimates the channel of one channel's symbols and delays their
cells until the estimate is ready. It takes the channel's data-job unloads
from the broadcast bus ``fo_*``, forms the least-squares estimate at every
scattered, P2 and frame-closing pilot column, keeps the active cells in a
four-slot data delay, and then equalization-passes each symbol in carrier
order. The pass rotates every pilot observation to the window offset and
common phase of the symbol, filters it in time (linear interpolation or a
causal recursion), interpolates in frequency with a host-loaded Wiener bank
and hands cell, estimate, class and pilot reference to ``bol_eq`` on ``ce_*``.
The unit also measures the frequency correlation of the channel estimate, from
which the host derives the delay spread, and it feeds the pilot columns of one
data symbol at a time to the transform engine as impulse-response (CIR) jobs.
A window probe, the first P2 window of a T2 acquisition frame transformed once
for its impulse response alone, gives a CIR job of its own P2 pilots and no
cells.

The unit consists of the modules below.

========================  ===========================================================
Module                    Function
========================  ===========================================================
``bol_chest``             memories, table port, tie-offs, status
``bol_chest_unload``      beat selection, classifier, reference sequence, estimates
``bol_chest_recip``       reciprocals of the pilot amplitudes, serial divider
``bol_chest_ctrl``        data-delay slots, symbol metadata, release rules, room
``bol_chest_col``         pilot column read, rotation, time filter, column queue
``bol_chest_rot``         pipelined CORDIC rotator (four instances)
``bol_chest_turn``        column turn to the delay centre, column prefetch queue
``bol_chest_eq``          carrier walk, Wiener window and MAC, turn back, output queue
``bol_chest_spread``      frequency correlation of the column estimates
``bol_chest_cir``         CIR job requests, column replay and zero padding
``bol_chest_centre``      unload-bus register, centre-carrier measurement and removal
``bol_chest_centre_avg``  running average of the centre-carrier line
``bol_chest_image``       image measurement on mirror pairs of data cells
``bol_cell_class``        carrier classifier of ``bol_cell`` (one instance)
========================  ===========================================================

2 Interface
===========

The parameter is listed below.

=================  ========  ==========================================
Parameter          Range     Meaning
=================  ========  ==========================================
``MAX_FFT_LOG2``   13 to 15  sizes ``K_max`` (6,913, 13,921 or 27,841)
=================  ========  ==========================================

The ports follow section 11 of the architecture and are listed below.

======================  ===  ============  ========================================================
Port                    Dir  Width         Function
======================  ===  ============  ========================================================
``ch_id``               in   2             channel of this instance
``ctl_vec``             in   CTL_W         control vector, ``CTL_WADV``, ``CTL_CCEN``,
                                           ``CTL_CCSH`` and ``CTL_NOMT`` are used
``cfg_banks``           in   2 x CFG_W     both active configuration banks
``ctl_restart``         in   1             channel restart
``ctl_gen``             in   2             current generation of the channel
``tbl_*``               i/o                table bus, ``TBL_PN``, ``TBL_WIENER`` and ``TBL_CFLAG``
``chest_wiener_wr``     out  1             a ``TBL_WIENER`` word is written in this cycle, to
                                           ``bol_eq`` (section 3.8)
``fo_*``                in                 unload bus, beats of ``JT_CH = ch_id``, data kind,
                                           ``JT_GEN = ctl_gen``
``fo_drop_valid``/tag   in   1, JT_W       dropped job
``dat_room``            out  1             the next data job of the channel can unload
``dat_empty``           out  1             every data-delay slot is free, section 3.6
``dat_break``           in   1             a data job with ``JT_DISC`` waits, section 3.6
``cir_room``            out  1             held high, section 3.10
``trk_cpe_*``           in   1, 16, JT_W   accumulated CPE of a symbol and its tag
``cir_job_*``           i/o  1, JT_W       CIR job request (valid/ready)
``cl_*``                i/o  1, 16 x 2     CIR samples to the transform (valid/ready)
``ce_*``                out                equalization pass, section 11.6 of the architecture
``ce_gap``              out  1             the symbol has a column without observation
                                           (``eq_gap``, section 3.3), held over the pass
``chest_stat``          out  64            frequency correlation, section 3.9
``rsmp_phase``          in   16            carrier phase of ``bol_rsmp``, 2 pi = 2^16, section 3.13
``rsmp_freq``           in   32            derotator word, bits 47:16 (``rsmp_stat[31:0]``)
``chest_img_*``         out  1, 1, 4,      image report to ``bol_adc``, section 3.13
                             16, 16
======================  ===  ============  ========================================================

3 Operation
===========

3.1 Unload pass
---------------

A beat is taken when ``fo_valid`` is high and ``fo_tag`` names this channel,
the data kind and the current generation. Every beat, margin included, passes
through ``bol_cell_class``, whose class comes out two cycles later. Carriers
0 to ``K_total - 1`` are kept. The reference bit ``w_k`` comes from the 11-bit
shift register loaded with ``CFG_SEED`` at ``k = 0``, and the pilot sign is
``w_k`` XOR bit ``l`` of ``TBL_PN``, read once at the first beat of the
symbol.

Each kept carrier is written to its data-delay slot at address ``k`` as 36
bits: real and imaginary mantissa, class and sign. A pilot column is written
to the pilot memory as the least-squares estimate ``Y * s / A`` (``s`` the
sign, ``A`` the amplitude of the class from the symbol's configuration bank).
The columns are listed below.

================  ==================================================  ===========  =================
Symbol            Carriers that give a column                         Bank         Address
================  ==================================================  ===========  =================
data              ``k mod (Dx Dy) = Dx (l mod Dy)``, class SP          0 or 1       ``k / Dx``
P2                ``k mod P2DX = 0``, class P2P                        2            ``k / P2DX``
frame-closing     ``k mod Dx = 0``, class P2P                          2            ``k / Dx``
================  ==================================================  ===========  =================

A data observation goes to bank ``floor(d / Dy) mod 2``, where
``d = l - N_P2`` is the data index, so each column holds its two latest
observations. In causal mode every data observation goes to bank 1. Edge
pilots away from a column position and continual pilots are classified and
carried to ``ce_ref`` but give no column. The divisions above are counters
that step with ``k``.

A window probe (``JT_STYPE`` of ``STYPE_PROBE``) is unloaded as the P2 symbol
of its window. The classifier takes it as a P2 symbol, and its P2 pilots are
written to bank 2 at ``k / P2DX``. Its cells are not written to the data
delay, it takes no slot and it has no equalization pass. It therefore gives no
``ce_*`` beat, writes no P2 estimate and enters none of the measurements of
sections 3.9, 3.12 and 3.13. Its pilots serve only its CIR job (section 3.10).

3.2 Symbol metadata and release
-------------------------------

Each slot keeps the symbol's tag, ``fo_exp``, data index and CPE. A ring of 32
entries indexed by ``d mod 32`` keeps the window offset ``JT_WOFF``, the
exponent and the CPE of every data symbol, and two registers keep those of the
latest P2 and frame-closing symbol. ``trk_cpe`` is matched to its slot by
symbol and frame index. The CPE that ``bol_trk`` reports for a window probe is
ignored, because it names the same symbol and frame as the P2 job of its
window. A probe therefore changes neither the epoch, the metadata nor the
slots.

A symbol whose unload follows the previous one (``l`` one higher, same epoch)
continues the epoch. A P2 with ``l = 0``, any other break in the sequence, and
the first symbol after a dropped job or a restart start a new epoch, and the
symbols still waiting are released. A released symbol keeps the state of its
own epoch for its pass, as it stood when the new epoch started: whether the
epoch began at a P2 symbol, the latest data symbol with a known CPE and
whether the closing symbol's CPE was known. A CPE that arrives later for a
released symbol changes none of these. The oldest slot starts its
equalization pass under the first rule that holds in the table below.

====================================  ==============================================
Symbol                                Ready when
====================================  ==============================================
P2 or frame-closing                   its own CPE is known
data, causal mode                     its own CPE is known
data, released                        its own CPE is known, latest observations held
data, frame with a closing symbol     the closing symbol's CPE is known
data, non-causal                      the CPE of data symbol ``min(d + a, L_data - 1)``
                                      is known, ``a = min(Dy - 1, 3)``
====================================  ==============================================

A released symbol holds its latest observations, whatever released it. After a drop or
restart the next unloaded symbol carries ``JT_DISC`` in ``ce_tag``, and the
filter history restarts with it.

3.3 Time filter
---------------

In non-causal mode, column ``c`` of data symbol ``d`` uses the observation
``p1`` (the latest at or before ``d`` at symbols with ``l mod Dy = c mod Dy``)
and ``p2 = p1 + Dy``, with ``H = H1 + (H2 - H1) (d - p1) / Dy``. The cases are
listed below. ``high`` is ``min(latest data symbol with a CPE, d + a)`` at the
start of the pass, and ``low`` is the first data index of the epoch.

===========================================  ==============================================
Case                                         Column estimate
===========================================  ==============================================
``p1 >= low`` and ``p2 <= high``             linear interpolation
``p1 >= low``, ``p2`` missing, closing       interpolation with the closing pilot as ``p2``
symbol known
``p1 >= low``, ``p2`` missing                ``H1`` held
``p1 < 0``                                   the P2 estimate stands for ``p1``, valid when
                                             the symbol's epoch began at a P2 symbol
``p1`` not valid, ``p2`` valid               ``H2``
neither valid                                zero, and the symbol is marked
===========================================  ==============================================

The P2 symbol of an epoch is equalized before every data symbol of it,
because the slots are used in order, so its estimate is in the pilot memory
when a data symbol that needs it starts.

A data symbol with a column that has neither observation is marked
(``eq_gap``) in the cycle after the start of its pass. The first observations
of its columns lie at ``d - Dy + 1`` to ``d``. The mark is set when one of
them at or after ``f`` is not valid, with ``f = d - Dy + 1`` in causal mode
and ``f = max(d - Dy + 1, high - Dy + 1)`` in non-causal mode, where the
columns before ``f`` have their ``p2``. A closing symbol that is known clears
the mark in non-causal mode. A marked symbol gives no impulse response
(section 3.10).

The P2 and closing pilots take the position that the missing observation
would have had (``p1`` or ``p2``), so the weights stay multiples of
``1/Dy``. The P2 estimate is the P2's own Wiener output at the carriers
``c * Dx``, written to bank 1 during the P2 pass (bank 0 in causal mode).

With ``Dy`` above 4 the look-ahead stops at three symbols, so columns whose
``p2`` lies further ahead hold ``H1``. ``Dy`` of 8 or 16 is meant for the
causal mode.

In causal mode bank 0 holds one recursive estimate per column, referred to
the symbol that last updated it. A column observed in symbol ``d`` is updated
as ``R = R' + (Y - R') / 2^CFG_ALPHA``, where ``R'`` is the estimate rotated
to ``d``, and written back. The first observation of an epoch loads ``R``
directly, seeded by the P2 estimate where there is one. Other columns pass
their rotated estimate.

A DVB-T frame has no P2 estimate, but its scattered pilots continue the
pattern of the previous frame, because a frame of 68 symbols is a whole
number of pilot periods. A causal DVB-T data symbol with ``l = 0`` that
follows the last data symbol of the previous frame, in the same
configuration bank and with no drop or restart between, therefore starts an
epoch that keeps the previous frame's estimates. In that epoch the symbols
of the previous frame take the data indices ``-1`` and below, and ``low``
becomes the previous epoch's ``low`` less ``L_data``, but not below ``-16``.
A column not yet observed in the new frame passes the estimate of the
previous frame, rotated to the symbol, where that estimate was made at or
after ``low``. The first observation of a column in the frame still loads
it, so the recursion restarts at every frame and the equalizer's causal
noise factor, which counts the observations from the frame start
(equalizer specification, section 3.6), stays exact. Without the held
estimates the columns of the phases not yet observed would be zero in the
first ``Dy - 1`` symbols of every DVB-T frame. The first epoch after a
start, drop or restart has no earlier estimate, and those columns are zero
until their first observation, so its first ``Dy - 1`` symbols are marked.

The metadata ring is addressed by the data index plus a running offset,
which grows by ``L_data`` modulo 32 at every such frame start. The entries
of the previous frame's last symbols are therefore not overwritten by the
first symbols of the new frame, which a ring indexed by ``d mod 32`` would
do for ``L_data = 68``.

Every observation from symbol ``m`` used in symbol ``l`` is first aligned from
exponent ``fo_exp(m)`` to ``fo_exp(l)`` and then turned by
``trk_cpe(l) - trk_cpe(m) + 2 pi k (JT_WOFF(l) - JT_WOFF(m)) / N``, with
``k`` the carrier index of the column.

3.4 Frequency interpolation
---------------------------

Carrier ``k`` of a symbol whose columns are ``S`` carriers apart (``Dx``, or
``P2DX`` for a P2) lies at phase ``p = k - j S`` above column ``j = floor(k / S)``.
The estimate is ``sum_t w[b][p][t] C[j + t - 3]`` for taps ``t`` of 0 to 7,
with ``w`` the signed Q1.14 coefficient of ``TBL_WIENER`` word
``b * 256 + p * 8 + t``.

The band-edge rule repeats the edge columns: a tap index below 0 takes column
0 and one above the last column takes the last column. The coefficients are
not changed at the edges. The last column is ``floor((K_total - 1) / S)``, so
the upper edge pilot gives a column only when ``K_total - 1`` is a multiple of
``S``.

Data and frame-closing symbols use bank ``b = CFG_WBANK``. P2 symbols, whose
pilots are ``P2DX`` apart, use bank ``(CFG_WBANK + 1) mod 8``. The rule by
which a bank counts as in use is that of the register specification (section
5.2), and ``bol_csr`` applies it.

The coefficients are real, so a bank fits a delay profile centred on zero
delay. The window places the midpoint of the first and last path
``CTL_WADV`` samples after its start (architecture, section 4.2), which for
an echo-free channel is a phase slope of ``2 pi k CTL_WADV / N`` across the
band. Column ``j`` is therefore turned by
``exp(+j 2 pi j S CTL_WADV / N)`` before the sum, and the estimate of carrier
``k`` is turned back by ``exp(-j 2 pi k CTL_WADV / N)``. Both angles are taken
modulo ``2^16`` of a turn. The P2 estimate written to the pilot memory is the
estimate after the turn back. The CIR columns and the correlation of section
3.9 are taken before the turn. Without the turn, a path at 34 samples of a 1K
symbol lies outside the span of a bank sized for plus or minus 32 samples, and
the estimate of a clean channel is then only 26 dB below the channel.

The acquisition configuration, which firmware writes before L1 is known,
names a Wiener bank like any other configuration. The project's firmware
stand-in writes ``CFG_WBANK`` 3 there, so the P2 symbols of the first frames
take bank 4 of the 6-carrier image, and the full configuration of
``t2_awgn_1k`` has ``CFG_WBANK`` 1, so bank 2. The acquisition bank does
lower the P2 MER of the first frames. With ``make test TEST=t2_awgn_1k``
(1K, 25 dB AWGN, seed 1) the P2 MER of the first frame is 20.30 dB (float
receiver 23.53 dB), against 21.32 dB over all 40 P2 symbols of the run, of
which the last 24 are under the full configuration. From the coefficients,
bank 4 passes a mean noise gain of 0.96 to a P2 estimate between the pilots,
against 0.74 for bank 2, which at the P2 pilot amplitude accounts for 0.45 dB
of that loss. The rest of the first frame's loss is not attributed by this
run. An acquisition configuration with ``CFG_WBANK`` 1, as in the full
configuration, would avoid the bank's share. That setting was not run.

3.5 Equalization pipeline
-------------------------

The pass reads one carrier every four cycles, so each Wiener RAM is read at
most one cycle in four. The column producer runs ahead of it, one column a
cycle when the column queue has room, and its output fills the column queue
(16 entries). ``bol_chest_turn`` takes a column from that queue whenever its
own eight-entry queue, counting the columns inside its rotator, has room, and
turns it (17 cycles). An eight-column window slides along the turned queue.
The stages of one carrier are listed below.

=========  ===========================================================
Cycle      Step
=========  ===========================================================
0          read the data delay at ``k``, the eight Wiener RAMs at ``{b, p}``
1          capture cell, coefficients and the column window
2 to 5     two taps a cycle, four 16 x 16 products
3 to 6     36-bit accumulation
7          round and saturate
8 to 24    turn back (17 cycles), push to the output queue
=========  ===========================================================

The output queue has 32 entries, and a carrier is issued only when the queue
has room for every carrier in flight. The 32 entries cover the 24 cycles from
issue to push, so after a stall of ``ce_ready`` the queue refills before the
port waits more than four cycles for a carrier.

The column producer reads the three pilot banks at ``c``, aligns the
exponents, forms the turn angles (two 16 x 16 products modulo ``2^16``),
rotates both observations in parallel (17 cycles) and applies the time
filter. A pilot-memory write always takes the port, and the producer waits for
a free cycle.

A new symbol starts when the previous one has left the output queue. Both
exponents of ``ce_*`` are the symbol's ``fo_exp``. In SISO ``ce_h2_*`` is
zero. Section 3.11 gives the MISO outputs.

3.6 Data delay and room
-----------------------

The four slots are used in order. ``dat_room`` is high when the reciprocals
are valid and the rule of the table below holds for the next symbol, which is
predicted from the last one unloaded and its configuration bank.

====================================  ==============================================
Next symbol                           ``dat_room`` needs
====================================  ==============================================
P2, first after a drop or restart,    every slot free, no CIR job pending
after a closing or last data symbol
frame-closing                         a free slot and no P2 waiting
data ``d_n``, non-causal              a free slot, the oldest waiting symbol a data
                                      symbol with ``d >= d_n - Dy`` and a pending
                                      CIR job of such a symbol
data ``d_n``, causal                  the same with ``d > d_n - Dy``
====================================  ==============================================

The unload of ``d_n`` overwrites the observations of ``d_n - 2 Dy``
(non-causal) or the raw observations of ``d_n - Dy`` (causal), so these rules
keep every observation a waiting symbol still needs. A stalled ``ce_ready``
therefore holds jobs back. ``dat_room`` refers to the job after the last one
unloaded, so the scheduler must not start a second data job of the channel
before the first has unloaded.

A data job whose tag carries ``JT_DISC`` does not follow the last one (a
partial DVB-T frame after a ``C_TALIGN`` write, a frame cut onto position 0,
or a window skip), so no prediction covers it. ``bol_fft`` starts such a job
only when ``dat_empty`` is high, which needs every slot free and no CIR job
pending, as for a P2. While the job waits and no data job of the channel
runs, ``bol_fft`` holds ``dat_break`` high, and every symbol in the delay is
released (section 3.2). Without the hold, a partial frame that starts at
position 28 while data symbols 20 to 22 wait (Dy 4) would overwrite the
observation of symbol 20 in the same bank and phase. ``dat_empty`` implies
``dat_room``.

3.7 Drops and restarts
----------------------

``fo_drop_valid`` for this channel, data kind and generation, or
``ctl_restart``, marks every slot released. The drop of a window probe is
ignored, because the probe is not part of the symbol sequence. A restart also
frees a slot that was being written and gives a slot still waiting for its CPE
the last CPE received. The next unload starts a new epoch once every slot is free.

3.8 Table port
--------------

The table port serves the tables below. ``TBL_CFLAG`` and ``TBL_CPL`` belong
to the classifier instance, which writes without an acknowledge. The
classifier is that of ``bol_cell`` (bol_cell Cell Mapper and Output Mux, section 3.1),
with its written bits and its rule for the data-type windows of a T2
acquisition bank.

==============  =========  ===========================================================
Table           Words      Access
==============  =========  ===========================================================
``TBL_PN``      128        read and written
``TBL_WIENER``  2,048      read and written
==============  =========  ===========================================================

The unit performs every access that reaches it. Whether a write is allowed
while the channel runs (a bank in use, the acquisition window) is decided by
``bol_csr`` in the first access cycle, by the rule of the register
specification (section 5.2), and a forbidden write ends with ``pslverr``
without a request on the table bus. The decision holds for the whole access,
because the configuration banks can only load the pending copy, which the rule
includes, and no register can be written while the access waits. In the cycle
in which a Wiener word is written, ``chest_wiener_wr`` is high, and ``bol_eq``
takes the noise factor of the word in that cycle (section 3.6 of the equalizer
specification), so factor and coefficient are written together or not at all.
An access waits for a cycle in which the datapath does not read that RAM, at
most one cycle, and is acknowledged one cycle later. A request that stays high after its acknowledge
is not served again until it falls. A Wiener read returns the coefficient
sign-extended to 32 bits.

3.9 Delay spread
----------------

For every data symbol the unit sums, over the time-filtered columns ``C_c``
for ``c >= 1``, ``P = sum |C_c|^2`` and ``R = sum C_c conj(C_(c-1))`` in 48
bits. A column and its partner are registered before their products are
formed, so a column enters the sums three cycles after it is pushed. At the
end of the symbol the three sums are shifted right together until ``P`` fits
20 bits and are latched in ``chest_stat`` as listed below.

==========  ========================================
Bits        Field
==========  ========================================
[63:44]     ``P``, unsigned
[43:22]     ``Re R``, signed
[21:0]      ``Im R``, signed
==========  ========================================

The host takes ``rho = |R| / P``, the correlation of the channel at a
separation of ``Dx / T_U``. The rms delay spread in samples is
``tau = sqrt(2 (1 - rho)) N / (2 pi Dx)``, which holds while
``2 pi Dx tau / N`` is small.

In MISO each column is correlated with the previous column of its own class,
so ``C_(c-1)`` above becomes ``C_(c-2)`` and the sums run over ``c >= 2``.
The columns of even index (``H1 + H2``) and of odd index (``H1 - H2``) both
enter, and their cross terms cancel, so ``P`` and ``R`` are twice the sums of
the two transmitters' own. Transmitters that cancel in one class, such as
two equal paths in antiphase, are still seen in the other. The separation is
``2 Dx / T_U``, and the host uses ``2 Dx`` in place of ``Dx``.

3.10 Impulse-response source
----------------------------

The first data symbol of the current generation whose pass starts while no
CIR job is pending is taken. A T2 data symbol of a bank with ``CFG_LDATA``
zero is never taken, because the acquisition configuration does not give
the scattered-pilot pattern and its impulse response would move the window.
A symbol marked with a column without observation (section 3.3) is never
taken either. Its zero columns put an alias of every path ``N / (Dx Dy)``
samples away, and ``bol_trk`` would place the window at the midpoint of a
path and its alias. The choice is made in the cycle after the start of the
pass, when the mark is known. When its pass ends the unit requests a CIR job
with the fields below and a second column producer computes the symbol's
time-filtered columns again. They leave on ``cl_*`` in column order, followed
by zeros up to ``M`` samples.

============  ==============================================================
Field         Value
============  ==============================================================
``JT_KIND``   ``KIND_CIR``
``JT_LOG2``   ``log2 M``, ``M`` the least power of two at or above the number
              of columns, and at least 512
``JT_NOUT``   ``M``, every tap
``JT_BIN0``   0
``JT_K0``     0
``JT_GEN``    ``ctl_gen``
other         as the tag of the symbol (window start, offset, budget, symbol)
============  ==============================================================

The replay reads the pilot memory only in cycles that the pass and the writes
leave free. A pending job counts as a waiting symbol in the room rule of
section 3.6, so in non-causal mode with ``Dy = 4`` the data job of ``m + 5``
waits until CIR job ``m`` has loaded. In causal mode the next equalization
pass waits until the job has loaded, because it would update the recursive
estimates that the replay reads. ``cir_room`` is held high, because the taps
go to ``bol_trk`` and the capture, which take every unload beat. A restart
abandons a pending job.

A window probe (section 3.1) is always taken, unless a CIR job is pending when
its unload starts. It is taken in the cycle after its first beat, and its job
counts as pending from then on, so the P2 job of the same window, which needs
no CIR job pending (section 3.6), cannot overwrite the probe's pilots in bank
2 before the replay has read them. The replay starts when the probe's unload
ends and reads the probe's own P2 columns in column order, with no time
filter, followed by zeros up to ``M``. The job carries the fields of the table
above with ``M`` the least power of two for which ``(K_total - 1) < M P2DX``,
and at least 512. Its ``JT_STYPE`` stays ``STYPE_PROBE``, as the tag of the
symbol, and its taps cover ``N / P2DX`` samples. A MISO probe gives the two
class jobs below from its P2 columns.

A probe whose unload starts while a CIR job is pending gives no CIR job, so
``bol_trk`` gives no done pulse for it and the window unit ends its wait at
the bound. In T2 acquisition no other CIR job can be pending, because
acquisition data symbols and P2 symbols are never taken, every job after a
P2 or acquisition symbol needs no CIR job pending (section 3.6), and the P2
job that follows a probe waits for the probe's job.

In MISO the symbol gives two jobs, one per class (architecture, section
6.5). The first carries the columns of even index (``H1 + H2``) and the
second those of odd index (``H1 - H2``), each packed in column order and
followed by zeros up to ``M2``, the least power of two at or above the
number of columns of the class and at least 512. ``JT_LOG2`` and
``JT_NOUT`` give ``M2``. The first job has ``JT_K0`` 0 and the second
``JT_K0 = M2``, and the other fields are those of the table above. Each
job's taps cover ``N / (2 S)`` samples with no copy (``S`` = ``Dx``, or
``P2DX`` for a probe), half the SISO span,
as the pilot grid of each class allows. The MISO flag is that of the
symbol's bank.

The replay runs once per job. Its columns leave the column queue in order,
and those of the other class are popped without a beat, so each job takes
about as many cycles as the SISO job. The second job is requested, and the
replay restarted, in the cycle after the last sample of the first job was
taken. The symbol's job counts as pending, for the room rule and for
``cir_hold``, until the last sample of the second job, and a restart
abandons both.

3.11 MISO
---------

The MISO rules of the architecture (sections 6.5 and 11.9) give every
column of odd index ``j`` the channel ``G- = H1 - H2`` and every even column
``G+ = H1 + H2``, where ``j`` counts columns of the symbol's own spacing
``S``. The unload pass, the pilot memory, the time filter and the data delay
are the same as in SISO, because every observation of a column has the same
class.

The Wiener sum of section 3.4 is kept as two sums. The taps of odd ``t``
fall on columns of the parity of ``j`` and form ``A``, the taps of even ``t``
fall on the other parity and form ``B``. Both are rounded as the SISO sum,
then turned back by two rotators with the same angle. With the turned values
``A'`` and ``B'`` the outputs are listed below.

=====================  =================================  ==============================
Carrier                ``ce_h``                           ``ce_h2``
=====================  =================================  ==============================
class SP, CP or P2P    ``A'``                             zero
any other class        ``(A' + B') / 2``                  ``(-1)^j (A' - B') / 2``
=====================  =================================  ==============================

A pilot thus carries the channel through which it was received, with its own
sign class. The halving rounds half up, and the halved difference saturates
at 16 bits. In SISO ``A`` and
``B`` are not formed, and the single sum is turned as in section 3.4, so a
SISO symbol gives exactly the output of a build without MISO.

A MISO bank uses the word layout of section 3.4. For phase ``p`` the taps of
odd ``t`` interpolate the class of column ``j`` from the columns ``j - 2``,
``j``, ``j + 2`` and ``j + 4``, and the taps of even ``t`` interpolate the
other class from ``j - 3``, ``j - 1``, ``j + 1`` and ``j + 3``. Both are
interpolators at spacing ``2 S`` and the geometry does not depend on the
parity of ``j``, so ``S`` phases suffice as in SISO. P2 symbols use bank
``(CFG_WBANK + 1) mod 8`` with the P2 spacing, as in SISO.

Each class is sampled at ``2 S``, so it supports a delay profile of at most
``N / (2 S)`` samples, half the SISO span, and four taps interpolate well only
well inside that span. The host must therefore size a MISO bank for a
narrower profile than the SISO bank of the same index. The MISO banks of the
project's table set share the profiles of the SISO banks (a multiple of one
eighth of the guard), so only their lower banks are usable. For spacing 3 at
1K the coefficients of one class sum to between 0.997 and 1.001 in bank 1
and to between 0.931 and 0.999 in bank 3, so bank 3 misses even a flat
channel by up to 7 % of its gain. ``chest_miso_dx6_dy2_nofc`` shows the
limit at spacing 6 in bank 1.

The band-edge rule keeps the class. A tap index ``i`` below 0 takes column
``i mod 2`` (0 or 1), and an index above the last column ``L`` takes ``L``
when ``i - L`` is even and ``L - 1`` when it is odd. A MISO symbol needs at
least two columns.

The P2 estimate written to the pilot memory at data column ``c`` (carrier
``c Dx``) is ``A'`` when ``c`` and ``j`` have the same parity and ``B'``
otherwise, which is ``H1 + (-1)^c H2``, the class of data column ``c``. The
closing-symbol pilots enter bank 2 as observations of their own class, which
is that of the data columns.

The mode is read from ``CFG_MISO`` of the bank named in the symbol's tag, so a
switch between SISO and MISO takes effect with the bank at a frame start. A
data symbol whose time filter reaches across a configuration change is not
possible, because the epoch restarts with every new frame.

3.12 Centre carrier
-------------------

``bol_chest_centre`` removes a constant line ``D`` from the centre carrier
``c = (K_total - 1) / 2`` (architecture, section 6.4). It measures the line on
the equalization pass of a symbol and subtracts the average of its
measurements from the centre carrier of every later unload, before the
least-squares estimate and the data delay. ``CTL_CCEN`` enables it, and
``CTL_CCSH`` sets the largest shift ``g_max`` of the average. ``ctl_restart``
clears the average, and so does ``CTL_CCEN`` while it is low.

``CTL_CCEN`` is taken per symbol at the first beat of its unload. A symbol
unloaded while it is low passes unchanged. A symbol unloaded before it fell
keeps its corrected centre cell, and the estimates that use that cell as a
pilot keep the correction too. This transient covers the symbols in the data
delay (at most four) and, in causal mode, the decay of the recursion. Once it
has passed, the output is exactly that of a build without the correction.

A symbol is measured when all of the following hold:

* its type is P2, frame-closing or DVB-T data, so its columns come from its
  own pilots or from data observations, never from a P2 estimate formed
  before the average was valid;
* its ``JT_GEN`` equals ``ctl_gen``, so a symbol of the old generation
  released at a restart is never measured, and no restart falls between the
  start of its measurement and the update of the average;
* the cell at ``c`` leaves ``ce_*`` with class SP, CP or P2P and a non-zero
  reference ``X_c`` (``ce_ref``, Q2.14);
* ``c`` is a multiple of the symbol's spacing ``S`` (``Dx``, or ``P2DX`` for
  a P2), so it lies on a column.

The unit watches the time-filtered columns as the column producer pushes them
(``col_push``), before the turn of section 3.4, and keeps the last 25 in a
window. These columns are aligned to the exponent, window offset and CPE of
the symbol, as the cells on ``ce_*`` are. The columns ``c + m S'`` for ``m``
of 1 to 6 on either side are taken, where ``S'`` is ``S`` in SISO and ``2 S``
in MISO, so a MISO symbol uses only the columns of the class of ``c``
(section 3.11). Each is turned by ``m`` times ``2 pi S' CTL_WADV / N``
(modulo ``2^16`` of a turn, as in section 3.4) through one ``bol_chest_rot``,
which centres a path at the window advance on zero delay relative to ``c``.
The channel at the centre is ``H_c = sum_m w_|m| C_(c + m S')`` with the
twelve-point Lagrange weights listed below, which sum to exactly ``2^14``.

=====  ============  ===========
``m``  Weight        Q1.14
=====  ============  ===========
1      6 / 7         14,043
2      -15 / 28      -8,777
3      5 / 21        3,901
4      -1 / 14       -1,170
5      1 / 77        213
6      -1 / 924      -18
=====  ============  ===========

For a path ``tau`` samples after the window advance the interpolation error
is ``1 - sum_m w_|m| exp(j u m)`` of the path, with ``u = 2 pi S' tau / N``.
It is 48 dB below the path at ``u = 1.18`` (``S = 6``, ``tau = 32`` at 1K) and
27 dB below it at ``u = 1.5``, and above ``u = 2`` it is as large as the
path. A channel with a path beyond about ``N / (3 S')`` samples after the
window advance therefore biases every measurement by a part of ``H_c X_c``.
The measured set of symbols and their pilot signs repeat every frame, so the
average converges to the line plus that bias and does not average it out.
Two channels of the requirements are affected, by computation (not by
simulation):

=========================================  =====  =========================
Channel                                    ``u``  Bias of the average
=========================================  =====  =========================
DVB-T 2K, guard 1/4, 0 dB echo at 461      2.12   about 1.15 ``|H_c|``
T2 1K, ``P2DX`` 6, 0 dB echo at 120        2.21   of the order of ``|H_c|``
=========================================  =====  =========================

In the first case the injected error is about 9 dB larger than the line it
removes. The unit has no inhibit for such channels and does not measure ``D``
from data cells. ``CTL_CCEN`` must therefore be low whenever a path lies more
than ``N / (3 S')`` samples after the window advance.

The line of the symbol at its exponent ``e`` is
``D_m = Y_c - round(H_c X_c / 2^14) + U``, where ``Y_c`` is the cell on
``ce_*`` and ``U`` is the value subtracted from that cell at its unload, kept
per data-delay slot. The average ``A`` is held in 36 bits with 8 fraction bits
at the exponent ``e_A`` of the measurement that loaded it. The first
measurement after a clear loads ``A = D_m`` and ``e_A = e`` and sets the gear
``g`` to 1. Every later one adds ``(D_m 2^(e - e_A) - A) 2^-g``, and ``g`` is
raised by one, up to ``g_max``, when the count of measurements reaches
``2^g``. The ``n``-th measurement is therefore taken with a gain of
``2^-ceil(log2 n)``, which lies between ``1 / n`` and ``1 / (2 n)``. The
weights are not equal. After four measurements they are 0.281, 0.281, 0.188
and 0.25, and once ``g`` has reached ``g_max`` the average decays
exponentially with a gain of ``2^-g_max``. A measurement whose ``e - e_A``
lies outside -7 to 8 loads the average again.

The DC loop of ``bol_adc`` is still gearing during acquisition (bol_adc ADC
Front End, section 2.2), and the line it leaves moves from one acquisition
frame to the next. In ``make test TEST=t2_mer_noiseless_1k`` an average that
carried the acquisition frames into lock with a gain of ``2^-4`` (``CTL_CCSH``
4) left data carriers 419 to 433 at 29.1 dB, against 40.3 dB when the average
started at lock. The first measurement of a frame whose previous measured symbol came
from a bank with ``CFG_LDATA`` zero is therefore taken with a gain of
``2^-1``, as the second measurement after a clear, and the gear continues
from there (``g`` of 2 and a count of 2, or ``g_max`` if that is lower).
Every acquisition frame and the first locked frame thus follow the line of
their own frame, while the earlier frames keep some weight against the noise
of a single measurement. Later locked frames add to the average as above.

The P2 symbols of the frame in which windows start are transformed before
the CP check of ``bol_trk`` (architecture, section 7), so after a wrong
integer offset their centre cell carries another carrier, and where the
fractional step waits for the CP result, the P1 fraction error.
They are measured and corrected like the others, but the first measurement
of the next frame loads the average as after a clear. The first job of a
generation carries ``JT_DISC``. When a symbol of the current generation from
a bank with ``CFG_LDATA`` zero starts its equalization pass with ``JT_DISC``
set, its ``JT_FRM`` is kept until ``ctl_restart``, and the symbols of such a
bank with that frame number count as that frame. A ``JT_DISC`` set later in
acquisition (a skipped window) moves the kept frame to the frame of that
symbol.

Every beat of the unload bus (``fo_*``, with ``fo_drop_*``) passes one
register in ``bol_chest_centre`` before it reaches ``bol_chest_unload`` and
``bol_chest_ctrl``. ``ctl_restart`` and ``ctl_gen`` pass the same register on
their way to those two blocks, so a restart meets the beats in the same
cycles as at the port. The job's centre carrier, exponent ``e`` and enable
are taken from its first beat, and the correction ``round(A 2^(e_A - e))``,
saturated to 16 bits, is kept in a register from the second cycle after. At the beat ``fo_k = c`` it is
subtracted from the real and imaginary parts as the beat enters the register.
The subtraction acts on every bank, so the acquisition P2 symbols leave on
the L1 port without the line once the average holds a measurement. Nothing is
subtracted before the first measurement or when ``e - e_A`` lies outside -7
to 8. The carrier ``c`` must lie at least three beats after the first beat of
the job, which holds for every configuration. The line does not share the CPE of the symbol, so neither the
measurement nor the subtraction is turned by it.

The average is not cleared when ``bol_trk`` makes an integer correction or a
pull-in after it has started, because ``bol_chest`` does not see the carrier
word. Such a change can happen at lock, where ``ctl_cp_en`` stays high. The
line then moves away from ``c`` while the old average is still subtracted.
With ``g_max`` 3 the old average falls by 40 dB in 35 measurements, which is
18 frames at 32K with two measured symbols a frame. Firmware that sees such a
change can clear the average by writing ``CTL_CCEN`` low for one symbol.

The measurement runs once a symbol, after both the cell at ``c`` and the
column ``c + 6 S'`` have been seen. It takes about 45 cycles, far less than a
symbol, so a single rotator serves it and no second measurement can be waiting.

3.13 Image measurement
----------------------

``bol_chest_image`` measures the image of the front end on every data symbol
of the current generation, T2 (``STYPE_DATA``) or DVB-T (``STYPE_TDATA``),
SISO or MISO (architecture, section 6.4). A T2 data symbol is measured only
when its bank has a non-zero ``CFG_LDATA``, because the classifier marks no
continual pilots in the data-type windows of an acquisition bank and their
fixed mirror products would bias the measurement. It starts in the cycle after
``eq_start`` and walks the pairs ``k`` and ``K_total - 1 - k`` for ``k`` from 0
to ``c - 1``, reading ``k`` and then its mirror from the slot being
equalized. A read is made only in a cycle in which the pass does not read
the slot and no unload writes it. The pass reads once in four cycles, so the
walk of ``K_total - 1`` reads ends after about a third of the pass, and the
bound checker asserts that it has ended when the pass ends.

Each cell is taken from the 36-bit slot word (mantissas and class). Its
power ``|Y|^2`` is formed as it arrives, the cross product ``Y_k Y_m`` when
the mirror arrives, and a pair counts when both classes are ``CLS_DATA``.
The sums are kept in 48 bits, the cross sum at twice its weight, so that
their quotient is ``E = 2 sum(Y_k Y_m) / sum(|Y_k|^2 + |Y_m|^2)``. After the
last pair both parts of ``E`` are formed by restoring division of their
magnitudes by the power sum, one quotient bit a cycle for 16 cycles, and the
quotients are limited to 32,767 and signed (Q1.15). A symbol without a data
pair gives no report.

The quotient is then turned by ``+2 phi`` in a ``bol_chest_rot`` instance
(17 cycles), ``phi`` being ``rsmp_phase`` in the cycle the division ends, and
leaves on ``chest_img_*`` with ``chest_img_log2`` from the symbol's bank.
``chest_img_use`` is high when ``|rsmp_freq|`` is below
``2^(23 - log2 N - s_r - s_d)``. The rate shift ``s_r`` is 0 while
``CTL_NOMT`` is at most 2.625 (the 8 MHz elementary rate), 1 up to 5.25, 2
up to 10.5 and 3 above, compared on the upper 16 bits of ``CTL_NOMT``
(Q4.12), so that a value rounded up by a few LSBs at 8 MHz keeps the full
gate. The delay shift ``s_d`` is 1 at 1K and 0 at the larger sizes. The gate bounds the error of the turn over the delay of the
report, at most 23.1 degrees at guard 1/4 at every elementary rate
(architecture, section 6.4). ``s_r`` is registered from ``CTL_NOMT`` every
cycle, and the whole shift is taken with ``log2 N`` at the start of the
walk, so a ``CTL_NOMT`` write reaches the symbols measured after it. The
report leaves about 40 cycles after the last read.

A restart aborts the walk and the division, and reports leaving within 31
cycles of it are dropped. ``eq_start`` or ``eq_done`` during a walk also
aborts it, because the slot may then be rewritten. Symbols released at a
restart carry the old generation and are not measured, and P2 and
frame-closing symbols are never measured.

The unit takes six 16 x 16 multipliers (two for the cell power and four for
the cross product), three 48-bit accumulators and two 50-bit subtractors.

4 Fixed Point
=============

Every quantization point is listed below. The combined error of the estimate
against the floating-point reference was measured by the tests of section 6,
run through ``python3 dv/run_tests.py --test 'chest*'``. The single
contributions were not measured.

=============================  =============  =================  ================  ===================
Point                          Width          Rounding           Saturation        Measured
=============================  =============  =================  ================  ===================
amplitude reciprocal           16, U1.15      truncation         0xFFFF below 0.5  not measured
least-squares estimate         16 x 2         round half up      16-bit            not measured
exponent alignment             16 x 2         round half up      16-bit, shift     not measured
                                              (right shift)      at most 15
turn angle                     16             modulo 2^16        none              not measured
CORDIC rotation, 14 stages     20 x 2, angle  truncation inside  16-bit            not measured
                               18             round at output
centre turns, column and back  as CORDIC      as CORDIC          16-bit            not measured
linear time interpolation      16 x 2         round half up      none needed       not measured
causal recursion               18 x 2         round half up      16-bit            not measured
Wiener sum                     36 x 2         round half up      16-bit            not measured
P2 estimate in bank 1 or 0     16 x 2         as Wiener sum      16-bit            not measured
correlation sums               48 x 3         truncation         none              not measured
centre-carrier channel         16 x 2         round half up      16-bit            not measured
centre-carrier average         36 x 2         truncation         none              not measured
                                              (gear shift)
centre-carrier subtraction     16 x 2         round half up      16-bit            ``line_*``, worst
                                                                                   1 LSB
whole estimate                 16 x 2                                              -65.4 to -69.0 dB,
                                                                                   worst 4.0 LSB
=============================  =============  =================  ================  ===================

5 Memories
==========

The RAMs of one instance are listed below (``MAX_FFT_LOG2 = 15``). Every RAM is
a ``bol_ram_sp``.

==================  =========================  ==============================
RAM                 Words x bits               Use
==================  =========================  ==============================
data delay          4 x 27,841 x 36            one RAM a slot
pilot memory        3 x 9,281 x 32             banks 0, 1 and 2
Wiener banks        8 x 256 x 16               one RAM a tap, flops
pilot signs         128 x 32                   ``TBL_PN``, flops
carrier flags       4,096 x 32                 inside ``bol_cell_class``
==================  =========================  ==============================

The slot word is 36 bits against the 32 of the architecture's memory table,
because class and sign travel with the cell. The 39-bit macros hold it at no
extra cost. MISO adds no RAM (section 3.11). It adds a second accumulator
pair, a second turn-back rotator and 32 bits in each entry of the output
queue.

6 Verification
==============

The testbench ``tb_chest`` reads a command file written by
``dv/unit/chest/run.py`` (configuration, table writes and readbacks, unloads
with their CPE, drops, restarts, resets, backpressure and stalls) and writes
every ``ce_*`` beat. A stand-in for the transform engine accepts each CIR job
after up to 200 cycles, starts its load up to 300 cycles later, takes ``cl_*``
with ready high 70 % of cycles and abandons the job on a restart. The script
compares the beats with the NumPy reference ``dv/unit/chest/chest_model.py``,
written from the description above. Cells, classes, pilot references,
exponents, carrier order and the tag fields must match exactly, every symbol
must appear exactly once, and the estimate must lie within 12 LSB of the
reference. ``ce_gap`` must be set on every beat of a symbol in which the
reference has a column with neither observation, and on no other beat.
Every CIR job must carry the fields of section 3.10, its columns must lie
within 12 LSB of the reference columns of its symbol and its padding must be
zero, and no job may come from a symbol that ``ce_gap`` marks. A MISO symbol
must give its even-class job and then its odd-class job, labelled from 0 and
from ``M2``, unless a restart falls between them. The bound checker ``chest_chk`` asserts the output handshake, the
memory port rules, the slot count, the start of a pass, the table acknowledge,
the CIR request and sample handshakes, an output gap of at most four cycles
while ``ce_ready`` is high, a zero column only in a pass marked ``eq_gap``,
``dat_empty`` only with ``dat_room`` high and no slot in use,
``ce_gap`` constant over a symbol, one centre-carrier measurement at a time,
a reload of the centre average only on a measurement that opens a frame after
the start frame, no ``ce_*`` beat of a window probe and no data-delay write
from a probe's unload. The tests run at 1K (``K_total = 853``) with
``MAX_FFT_LOG2 = 13``, a three-path channel with slow path drift, random CPE
steps, window moves and exponents of 3 and 4.

The tests and their figures are listed below. Each figure was measured by the
named test through ``python3 dv/run_tests.py --test 'chest*'``.

==================================  =========================================  ==========  ===========  =========
Test                                Case                                       Estimate    Model        CIR jobs,
                                                                               against     against      worst
                                                                               reference   channel      column
==================================  =========================================  ==========  ===========  =========
``chest_pattern_dx3_dy4_fc``        Dx 3, Dy 4, closing symbol, three frames   -68.8 dB    -45.4 dB     16, 2.5
``chest_pattern_dx6_dy2_nofc``      Dx 6, Dy 2, no closing symbol              -68.5 dB    -45.5 dB     15, 2.1
``chest_pattern_dx6_dy4_nofc``      Dx 6, Dy 4, no closing symbol              -67.6 dB    -35.3 dB     16, 2.4
``chest_pattern_dx12_dy16_fc``      Dx 12, Dy 16, non-causal                   -66.5 dB    -24.9 dB     15, 2.4
``chest_causal_dx3_dy4``            causal, alpha 2                            -65.6 dB    -16.2 dB     38, 4.9
``chest_causal_dx6_dy16``           causal, Dy 16                              -65.4 dB    -13.2 dB     38, 3.3
``chest_causal_dvbt_dy4``           causal DVB-T, Dx 3, Dy 4, three frames     -65.9 dB    -13.0 dB     56, 5.1
                                    of 20 symbols, no closing symbol
``chest_causal_dvbt_restart``       as ``chest_causal_dvbt_dy4`` with a         -66.0 dB    -12.2 dB     49, 5.1
                                    restart two symbols before the end of the
                                    second frame
``chest_wiener``                    bank 5, writes to a bank in use and the    -67.1 dB    -33.7 dB     4, 2.3
                                    sign table while running, performed, one
                                    ``chest_wiener_wr`` strobe a Wiener write
``chest_centre``                    Dx 6, Dy 2, bank 1, ``CTL_WADV`` 32,       -65.8 dB    -54.3 dB     12, 1.9
                                    paths at 32 and 38 samples
``chest_centre_dx3``                Dx 3, Dy 4, P2DX 6, closing symbol,        -66.1 dB    -46.4 dB     12, 2.2
                                    otherwise as ``chest_centre``
``chest_full_rate``                 Dy 4, one symbol every 20 K_total cycles,  -68.8 dB    -46.5 dB     28, 2.2
                                    no job held by ``dat_room``
``chest_stall_dy2``                 Dy 2, output stalled 60,000 cycles, 21     -68.6 dB    -46.3 dB     12, 2.0
                                    jobs held
``chest_cir_late``                  Dx 6, Dy 4, every CIR job accepted         -67.5 dB    -35.5 dB     7, 2.0
                                    100,000 cycles after its request, 15
                                    jobs held
``chest_drop``                      job dropped in mid-frame                   -68.8 dB    -38.7 dB     13, 1.8
``chest_restart``                   restarts between and inside unloads        -67.6 dB    -19.0 dB     6, 1.8
``chest_epoch_p2``                  N_P2 2, Dy 2, L_data 5 with closing        -69.5 dB    -45.1 dB     6, 2.7
                                    symbol, data symbols 3 to 5 lost without
                                    a drop in one frame and through drops in
                                    the next, every data symbol within
                                    -15 dB of the true channel
``chest_dvbt_partial``              DVB-T, Dy 4, frames of 8 symbols, a frame  -68.5 dB    -16.3 dB     13, 2.0
                                    cut after its symbol 0, then a partial
                                    frame at 5 to 7, four symbols marked
``chest_causal_dvbt_partial``       the same in causal mode, six symbols       -67.1 dB    -9.4 dB      21, 3.6
                                    marked
``chest_dvbt_realign``              DVB-T, Dy 4, frames of 16 symbols, a       -68.7 dB    -34.5 dB     30, 2.2
                                    frame cut after symbol 6 while 4 to 6
                                    wait, a partial frame from 12 with
                                    ``JT_DISC``, no drop
``chest_backpressure``              ``ce_ready`` high 40 % of cycles           -67.1 dB    -38.2 dB     10, 2.0
``chest_reset``                     reset in mid-traffic, table access in the  -69.0 dB    -47.4 dB     6, 1.7
                                    first cycle after it, continual-pilot
                                    lists written again after it
``chest_reset_verilator``           the same, second simulator                 -69.0 dB    -47.4 dB     6, 1.7
``chest_miso_dx3_dy4_fc``           MISO, Dx 3, Dy 4, P2DX 3, closing symbol   -66.8 dB    -44.7 dB     30, 4.5
``chest_miso_dx6_dy2_nofc``         MISO, Dx 6, Dy 2, P2DX 3, fails its        -66.4 dB    -28.8 dB     30, 3.5
                                    limit of -35 dB
``chest_miso_dx3_dy4_causal_fc``    MISO, causal, alpha 2                      -65.1 dB    -22.5 dB     54, 6.5
``chest_miso_dx3_dy4_centre_fc``    MISO, ``CTL_WADV`` 32, first transmitter   -64.8 dB    -47.1 dB     30, 3.5
                                    at 32 and 38 samples, second at 35 and 41
``chest_miso_switch``               SISO and MISO frames from the two banks    -66.9 dB    -45.2 dB     40, 4.5
``chest_miso_full_rate``            ``chest_full_rate`` sent in MISO, no job   -66.4 dB    -37.5 dB     56, 2.9
                                    held by ``dat_room``
``chest_miso_stall_dy2``            ``chest_stall_dy2`` sent in MISO           -65.8 dB    -25.8 dB     24, 2.1
``chest_miso_drop``                 ``chest_drop`` sent in MISO                -66.3 dB    -35.7 dB     26, 2.2
``chest_miso_restart``              ``chest_restart`` sent in MISO             -65.7 dB    -12.6 dB     12, 2.2
``chest_miso_backpressure``         ``chest_backpressure`` sent in MISO        -63.9 dB    -2.8 dB      20, 1.9
``chest_miso_reset_verilator``      ``chest_reset`` sent in MISO, second       -66.2 dB    -37.7 dB     12, 2.4
                                    simulator
``chest_switch_dy1``                Dy 1 without closing symbol in bank 0      -65.8 dB    -51.5 dB     32, 2.3
                                    for two frames, then Dy 4 in bank 1
``chest_miso_switch_dy1``           ``chest_switch_dy1`` with MISO in both     -65.5 dB    -43.7 dB     64, 2.7
                                    banks, second transmitter at 32 samples
                                    (full suite)
``chest_line_dx3_dy4``              ``chest_centre_dx3`` with P2DX 6 and a     -66.9 dB    -46.2 dB     12, 3.0
                                    line at the centre carrier, correction
                                    on, ``CTL_CCSH`` 3
``chest_line_miso``                 the same in MISO with P2DX 3               -64.8 dB    -46.2 dB     12, 3.1
``chest_line_restart``              ``chest_line_dx3_dy4`` with a restart      -66.0 dB    -46.8 dB     18, 3.1
                                    right after the P2 symbols of a frame,
                                    the line back at another phase
``chest_line_acq``                  three acquisition frames of four P2        -66.6 dB    -47.4 dB     12, 2.4
                                    symbols from a bank with ``CFG_LDATA``
                                    zero, the first flagged ``JT_DISC`` with
                                    another line, then two frames of
                                    ``chest_line_dx3_dy4`` from bank 1
``chest_image``                     Dx 6, Dy 4, closing symbol, data cells     -67.8 dB    -44.8 dB     15, 4.6
                                    with an image of 0.03 - 0.02j, carrier
                                    phase 0x2345, frequency inside the gate
``chest_image_gate``                the same, phase 0xC123, frequency          -67.8 dB    -44.8 dB     15, 4.6
                                    outside the gate
``chest_image_gate_1m7``            ``chest_image`` with ``CTL_NOMT`` of the   -67.8 dB    -44.8 dB     15, 4.6
                                    1.7 MHz rate, frequency inside the 8 MHz
                                    gate and outside the 1.7 MHz one
``chest_miso_image``                ``chest_image`` sent in MISO               -66.1 dB    -25.7 dB     30, 3.7
``chest_probe``                     three T2 acquisition frames (N_P2 2,       -69.1 dB    -33.8 dB     4, 2.4
                                    ``CFG_LDATA`` zero, four data-type
                                    windows) each led by a probe of P2 0,
                                    the second probe dropped, then a locked
                                    frame from bank 1
``chest_miso_probe``                ``chest_probe`` sent in MISO               -66.6 dB    -30.5 dB     8, 2.2
``chest_probe_busy``                ``chest_cir_late`` with a probe sent in    -67.5 dB    -35.5 dB     7, 2.0
                                    mid-frame while a CIR job is pending
==================================  =========================================  ==========  ===========  =========

The CIR figure counts the jobs checked, two for every MISO symbol, and
the worst column error among them. ``chest_causal_dvbt_dy4`` also compares
the first three symbols of the second and third frames with the true
channel and fails where one is worse than the worst later symbol of those
frames. It reached -14.5 dB against -12.6 dB, and -2.2 dB before the
previous frame's estimates were held (section 3.3). The worst estimate error of any SISO test is 4.0 LSB
(``chest_causal_dx6_dy16``) and of any MISO test 5.2 LSB
(``chest_miso_dx3_dy4_causal_fc``), against the limit of 12. The two ``chest_centre`` tests run with ``CTL_WADV`` at 32
and the first path at 32 samples, as the window placement leaves it, and also
require the estimate to lie at least 40 dB below the true channel. The other tests run
with ``CTL_WADV`` at 0. Every test also checks the measured correlation
``rho`` against the reference within 0.002 and prints the delay spread beside
the channel's rms delay spread (6.34 samples). The simulator tests start from a random state of the
unit. The model-against-channel figure includes the lag of the filters behind
the path drift and, after a restart or in causal mode, columns without a valid
observation. It is printed for information and has no limit.

The image tests also compare every report of section 3.13 with the
formula ``2 sum(Y_k Y_m) / sum(|Y_k|^2 + |Y_m|^2)`` over the data pairs of
the cells that the test unloaded, turned by twice the carrier phase, in the
test script, within 8 LSB of Q1.15, and check the gate bit against the rule
of section 3.13 and ``log2 N``. ``chest_image`` and ``chest_image_gate`` set
``CTL_NOMT`` to its 8 MHz value, and ``chest_image`` runs at -3,000 words,
inside the 1K gate of 4,096 words. ``chest_image_gate_1m7`` runs at the same
frequency with ``CTL_NOMT`` of the 1.7 MHz rate (0xD01F44659E4A), whose 1K
gate is 512 words, so every report must be marked unusable. With the shift
held at ``23 - log2 N``, the unscaled gate of 8,192 words, the same test
failed on every report. Each gives 27 reports, one per data symbol, none for
the P2 and closing symbols, with a worst error of 1.7 LSB (``chest_image``,
``chest_image_gate_1m7``, ``chest_miso_image``) and 1.8 LSB
(``chest_image_gate``).

The three probe tests run their stimulus twice, with and without the probes,
and require the beats and the data CIR jobs of the two runs to be identical
bit for bit, and no beat to carry ``STYPE_PROBE``. Each probe that is not
dropped must give exactly one CIR job (two in MISO) with the tag of the probe
and the fields of section 3.10, and its columns must lie within 2 LSB of the
least-squares estimates of its own P2 pilots, which the test script computes
from the samples it sent. The limit covers the rounding of the estimate and
the residual angle of the rotator at zero angle. The worst column was 1.3 LSB
(``chest_probe``) and 1.5 LSB (``chest_miso_probe``). The probe of
``chest_probe_busy`` must give no job, because a CIR job is pending when it
starts. On the RTL before the window probe was built, all three tests ran to
the testbench watchdog, and in the first two the checker reported zero columns
in passes not marked ``eq_gap``.

The MISO tests send the frame from two transmitters by the rules of
section 3.11, the second through its own channel (paths at 4 and 15 samples
unless listed), and load MISO banks built by ``chest_model.py``. Both
estimates must lie within 12 LSB of the reference, where ``ce_h2`` counts as
a second block of carriers (worst 4.0 LSB). The figures in the table cover
both estimates, pilots with the channel of their own class. The non-causal
MISO tests also require the estimates to lie at least 35 dB below the true
channels. ``chest_miso_dx6_dy2_nofc`` misses that limit at -28.8 dB while
matching the reference, because four taps per class at a spacing of 12
carriers interpolate a 1K channel with paths up to 23 samples that poorly. The
tests that repeat a SISO scenario in MISO (``--miso``) check the control
paths and have no such limit. Where the scenario has a pilot spacing of 6 or
12, its channels lie beyond what four taps per class at twice that spacing
interpolate, so their model-against-channel figure is poor (-2.8 dB for
``chest_miso_backpressure`` at Dx 12).
Every SISO test requires ``ce_h2`` to be zero. The checker also asserts that
the two turn-back rotators stay in step and that ``ce_h2`` is zero for a
SISO carrier or a pilot.

The three ``chest_line`` tests add a line of amplitude 0.3, 10.5 dB below a
carrier of unit channel, to the centre carrier of every unloaded symbol, and
expect the output of the same symbols without the line. The first frame is
left unchecked while the average forms from the first P2, and so are the CIR
jobs of that frame. ``chest_line_restart`` also leaves the first frame after
its restart unchecked. Its line changes phase at the restart, so an average
reloaded by the released P2 symbols of the old generation leaves the centre
cells of the later frames far outside the limit. A copy of
``bol_chest_centre`` made under ``build/`` as a deliberate test bug, which
measures every generation, failed it by up to 337 LSB. From the second frame on, the centre cell must lie within
3 LSB of the cell without the line and every other cell must match exactly.
The worst centre cell was 1 LSB in all three tests, and the estimate stays within
the limit of 12 LSB of the reference computed without the line. The other
tests run with ``CTL_CCEN`` low and are unchanged bit for bit. The
``chest_line`` tests are listed in the full suite, because the time of the
continuous-integration suite is used up.

``chest_line_acq`` leaves its first two frames unchecked and checks the third
acquisition frame and both later frames. Its first frame carries a line of
amplitude 0.5 at another phase, as a frame windowed before the CP check
would, so the average must drop it at the second frame. The worst centre cell
was 2 LSB. The RTL before the acquisition frames were measured failed it by
up to 517 LSB, and a copy of ``bol_chest_centre`` made under ``/tmp`` as a
deliberate test bug, with the load at the frame after the start frame
removed, failed it by up to 163 LSB.

``chest_switch_dy1`` follows the configuration change of an acquisition,
whose configuration has ``Dy`` 1. The reference must take the release rule,
the look-ahead and the pilot positions from the bank of each symbol, as the
unit does. Taken from the first configuration, they released the first data
symbols after the change before their later observations and held the P2
estimate at the edge columns, where it differs most from the pilots.

A copy of ``bol_chest_ctrl`` without the data-symbol room rule, made under
``build/`` as a deliberate test bug, was run on the ``chest_stall_dy2``
stimulus: 16 symbols failed, off by up to 3,455 LSB.

7 Timing
========

Every multiplier is 16 x 16 or narrower and is followed by a register, except
the two products of the correlation sums, which share a stage with their add.
The longest adder chains are the 36-bit accumulation of two products and the
48-bit correlation sums. The column choice in ``bol_chest_col`` (data index
arithmetic and the 32-to-1 metadata selection) and the transform-size search
in ``bol_chest_cir`` are the deepest logic ahead of a register.

``cfg_banks`` is registered once at the unit's input, and every block
except the table port reads that copy, so no path from the port reaches the
column, unload, CIR or control logic. The copy lags the port by one cycle.
A bank is loaded only while it is free and is named by no job in the unit,
so the lag is never seen at the outputs. The table port compares the Wiener
bank of a write with the port itself, as section 3.8 requires from the
cycle of the load.

The unload bus is registered in ``bol_chest_centre`` (section 3.12), so the
unload pass and the slot control see only registered inputs from it, one
cycle later than the port, and take ``ctl_restart`` and ``ctl_gen`` from the
same register. ``bol_chest_cir`` and ``bol_chest_centre`` take them from the
port. The centre-carrier correction lies between the port
and that register: an equality compare of ``fo_k`` with a register, a
saturating 17-bit subtraction of a register and a multiplexer. The update of
the centre-carrier average takes four stages (alignment, difference, gear
shift, add), because a measurement comes at most once a symbol.

``make synth-unit UNIT=chest`` at full size lists no path from the unload
bus or the beat register among its negative ends (ideal clocks, before
repair). Its worst path is the data-delay write data of ``bol_chest_unload``
(-250 ps), and the worst of ``bol_chest_centre`` is the tap-weight multiply
(-186 ps). Its layout estimate meets the clock with 70 ps to spare. The same
target on the RTL before the window probe gave -250 ps, -85 ps and 43 ps. No
path of the probe logic (the probe's unload, its CPE and drop filter and its
CIR take) is among the negative ends of the run with it, and the ends that moved
lie in datapaths that the probe does not change. The layout
figures below were taken before the register was added and have not been
repeated.

The release build (``MAX_FFT_LOG2`` = 13), laid out with ``make pnr-unit
UNIT=chest``, still misses the clock, by 93 ps at the slow corner on paths
from ``fo_tag`` into the unload pass and by 2 ps of hold at the fast
corner. The paths from ``cfg_banks`` are gone. Section 4.4 of the
implementation document gives the figures and the register on the unload
stream that is the next fix.

8 Not Built
===========

Continual pilots and edge pilots away from a column position give no
estimate. MISO with one column per class or fewer is not supported. The image
measurement is not unit-tested on DVB-T symbols or across a restart (section
3.13). The centre-carrier
correction has no clear on a change of the carrier word and no inhibit for
channels with a path beyond ``N / (3 S')`` samples after the window advance
(section 3.12). The unit was not run at 32K in
simulation, and the full-rate test paces symbols from a cycle count rather
than from a transform engine.
