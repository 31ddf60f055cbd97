==============================
Bolero-DEMOD Architecture
==============================

1 Design
========

Bolero-DEMOD is a multi-channel DVB-T2 and DVB-T demodulator front end. Each
channel takes complex baseband from its own dual ADC, acquires and tracks the
signal, and produces equalized cells with per-cell CSI, the channel impulse
response and per-carrier MER. The channel datapaths are replicated by a
generate loop over ``NCH``. One FFT engine (``bol_fft``), one output mux
(``bol_cell_mux``) and one register block (``bol_csr``) are shared by all
channels.

The build parameters are listed in the table below.

=================  ==================  ========  ==========
Parameter          Range               Default   make pnr
=================  ==================  ========  ==========
``NCH``            1 to 4              2         1
``MAX_FFT_LOG2``   13 to 15            15        13
``ADC_W``          10 to 14            12        12
=================  ==================  ========  ==========

::

                per channel (x NCH)                                  shared
    ADC --> bol_adc --> bol_rsmp --+--> bol_p1 ------------+
   48 MHz   FIFO, DC,   CORDIC,    |                       | P1 jobs
            IQ, AGC,    chan filt, +--> bol_gi ------------+-----> bol_fft ---+
            HB 1/2      Farrow          GI metric, ring,   | data   engine,   | unload bus
            ^ gain      ^  ^            windows  <---------+ jobs   banks,    | (fo_*)
          tuner         |  +---------- bol_trk <------------------- scheduler |
                        +------------- CP, CPE, FLL, SCO, window <------------+
                                                                              v
    AXI4-Stream <-- bol_cell_mux <-- bol_cell <-- bol_eq <-- bol_chest <------+
    cells, L1 cells                  maps, tags   1/x, CSI   pilots, delay,
                                                  MER        time + Wiener
    APB4 <--> bol_csr (registers, banks, tables, captures, interrupts)
              bol_ctl per channel (acquisition and lock)

2 Clocks, Resets and Rates
==========================

2.1 Clocks
----------

The core clock ``clk`` runs at 400 MHz. Each channel has its own ADC clock
``adc_clk[c]`` of 48 MHz. APB4 and both AXI4-Stream ports are synchronous to
the core clock. The only crossing is the ADC FIFO inside ``bol_adc``. Its gray
pointers pass through ``bol_sync2``.

2.2 Resets
----------

Every reset is active low and asserted asynchronously at its port. The core
reset is released through ``bol_rst_sync`` in each clock domain. Control state
is reset. RAM contents are not, and no logic reads a RAM word before writing
it.

A reset of one ADC domain alone flushes that channel's FIFO but clears no
flop. The core side takes it on core edges through a synchronizer and
discards the FIFO contents, and the ADC side stops writing through a
handshake on ADC edges, so no flop that outlives the reset sees it change
between two edges of its clock. The core side sees no samples from the third
core edge after the reset asserts until it has ended. ``adc_sig_present``
falls at every ADC reset that the core side takes, however short, and
``bol_ctl`` reports loss of signal and restarts acquisition once samples
return (ADC front-end unit specification, section 2.1).

A core reset alone resets everything in the core domain. The write side of
every ADC FIFO discards samples until the core side is out of reset. While the
core domain is in reset, ``pready`` is low and both ``tvalid`` outputs are low,
so no port accepts or offers a transfer.

2.3 Rates
---------

The sample rates set how many core cycles each unit has per sample.

==============================  ======================  ======================
Point                           Rate                    Core cycles a sample
==============================  ======================  ======================
ADC input                       48 MS/s                 8.33
After half-band decimation      24 MS/s                 16.7
Elementary rate                 up to 12 MS/s           33.3 or more
==============================  ======================  ======================

Front-end units fold their arithmetic over these cycles. Every internal stream
uses valid/ready. A consumer that is specified for a rate asserts ready at that
rate, and a concurrent assertion checks that it never refuses a beat the rate
allows.

3 Units
=======

The units and their main RAMs are listed below.

=================  ==========  ==============================================  ===========================
Unit               Instances   Function                                        Main RAMs
=================  ==========  ==============================================  ===========================
``bol_adc``        channel     async FIFO, DC removal, IQ correction (blind,   FIFO
                               in lock from the image report), AGC with
                               tuner gain word, half-band 48 to 24
``bol_rsmp``       channel     CORDIC derotator, channel filter, cubic         none
                               Farrow, 48-bit phase accumulators
``bol_p1``         channel     C-A-B correlators, SFN-aware peak, P1 job,      delay lines, bin RAM
                               integer search, S1/S2, FEF recognition
``bol_gi``         channel     guard-interval metric, sample ring, frame       sample ring
                               flywheel, symbol windows, data jobs
``bol_fft``        shared      radix-2^2 engine, block floating point,         four bank pairs, small set
                               EDF scheduler, load and unload
``bol_trk``        channel     CP integer check, CPE, FLL, sampling offset,    previous CP values
                               window placement
``bol_chest``      channel     reference sequence, pilots, time filter,        pilot memory, data delay
                               Wiener interpolation, delay spread, CIR
                               source, centre carrier, image measurement
``bol_eq``         channel     Newton-Raphson reciprocal, Alamouti, noise      MER accumulators
                               variance, CSI, MER
``bol_cell``       channel     carrier classifier, maps, tags, L1 routing      none
``bol_cell_mux``   shared      cell-by-cell channel interleave, two ports      none
``bol_ctl``        channel     acquisition and lock state machine              none
``bol_csr``        shared      APB4, registers, banks, tables, interrupts      capture RAMs
=================  ==========  ==============================================  ===========================

The carrier classifier ``bol_cell_class`` belongs to ``bol_cell`` and is
instantiated in ``bol_chest`` and ``bol_cell``, so both agree by construction.
Each instance holds its own copy of the carrier flag table and of the two
continual-pilot lists (section 8.3), written together by the table bus, so the
two never contend for a read port. ``bol_trk`` needs the fixed set of
continual-pilot positions, whereas the classifier reports a scattered pilot
where a continual pilot coincides with one. It therefore keeps its own copy of
the two lists, filled from the same table writes.

Every RAM is a ``bol_ram_sp`` instance. An array over 4,096 bits is tiled onto
the PDK's ``fakeram7_2048x39`` macros (``fakeram7_256x32`` for 256 words or
fewer). Smaller arrays stay in flops.

4 Sample Ring and Symbol Window
===============================

4.1 Sample ring
---------------

``bol_rsmp`` numbers every elementary-rate sample with a free-running 32-bit
absolute index ``smp_sidx``. Every event (P1 position, window start) is given
in that index, and comparisons are made modulo 2^32.

``bol_gi`` writes every sample into a ring of ``2 * MAX_FFT`` words of 24 bits
(``{q, i}``), held in four banks interleaved by sample index (bank
``sidx % 4``, word ``(sidx / 4) % (MAX_FFT / 2)``). The ring serves the
guard-interval metric and every transform load. A read returns four
consecutive samples from any start index. A ring write takes priority, so a
read request is not granted in a cycle that writes. After the fractional
carrier step made at the guard found, the transform reads of samples written
before the step are rotated as if derotated with the corrected word
(section 7, step 5). Because indices compare modulo 2^32, a read made 2^31
samples or more after the step would again find its samples older than the
step. The rotation is therefore disarmed once the write index is more than
``2 MAX_FFT + 64`` samples past the step index, when the ring holds no older
sample, and only distances below ``2^(MAX_FFT_LOG2 + 2)`` are rotated.

4.2 Frame flywheel and windows
------------------------------

A window is a start index and a length ``N``. The symbol logic counts symbols
of ``N + N_G`` samples from the frame start given by P1 (T2) or by the
guard-interval peak (DVB-T), places each FFT window at
``symbol start + N_G - advance + offset - base``, and issues one data job per
symbol with its tags. ``advance`` is ``CTL_WADV``. ``offset`` is the window
offset set by ``bol_trk``. ``base`` is the window base, which keeps the
windows of a locked frame in place across its P1 (below). The P1 itself occupies 2,048 samples ahead of the first P2
symbol.

``CTL_WADV`` is the delay from the window start at which the window places the
centre of the channel. That centre is the midpoint of the first and last path
of the impulse response (bol_trk Tracking, section 3.8). In a T2 channel every
acquisition frame measures it on a probe of its first P2 symbol before any of
its symbols leaves (section 4.2.1). Before that measurement, and in a DVB-T
channel until the first request of ``bol_trk``, the centre is the middle grid
of the guard-interval run that found the guard (T2) or the guard-interval peak
(DVB-T). A T2 frame keeps its start at P1, and the window base places its
windows on that grid and carries it across the later P1s of the
acquisition into the first locked frame (guard-interval unit
specification, sections 3.1 and 4.2). Firmware sets ``CTL_WADV`` to
``N_G / 2``, so that every path of a span up to ``N_G`` lies in the guard
with equal margins at both ends, and the Wiener banks, which are turned to
``CTL_WADV`` (section 6.1), see the paths centred. The earlier rule placed
the first path ``CTL_WADV = N_G / 4`` samples in. It put the last path of
any span above ``3 N_G / 4`` past the guard and left a post-echo in the edge
of the bank, and it read the taps of the last quarter of a job as
pre-echoes, which took a 0 dB echo at 120 samples of a 1K symbol with
``Dx = 6`` for a pre-echo and moved the window 107 samples early.

``bol_trk`` requests window offsets as absolute values, computed from the
tagged offset of the symbol whose measurement it used, and ``bol_gi`` sets the
offset rather than adding to it, so a measurement taken before a move never
applies that move twice. A new offset takes effect at the next symbol whose
window has not been issued.

The carrier offset measured from P1 is loaded into the derotator when the
decode arrives, several thousand samples after the P1 start (four P2
symbols at 1K in ``make test TEST=p1_edge_hi_plus_1k``, and part of the only
P2 symbol at 32K). The samples before
the load are in the ring with the old offset, and the P2 symbols cut from
them do not correlate with the sent ones. ``bol_ctl`` therefore pulses
``ctl_frq_load`` in the cycle that it loads ``ctl_frq_off``, and ``bol_gi``
keeps the ring write index at that pulse plus 64 samples as a floor. The 64
samples cover the derotator, channel filter and Farrow pipeline, which hold
about 40 elementary-rate samples. During acquisition a window that starts
before the floor is skipped and never issued, so no symbol
with the old offset reaches the FFT, the CP check or the L1 port. The floor
is dropped at the first window issued after it and at every restart. L1 is
then read from the first frame whose P2 symbol 0 lies wholly after the load,
which is the frame after the first P1 at every size. Two other cures were
rejected. Correcting the held samples needs a phase ramp that stops at the
load sample, while the FFT rotator applies one ramp over the whole window.
Delaying the stream until the decode would cost a delay line of up to 10,240
samples in every channel.

At lock the frame timing runs as a flywheel. The flywheel schedules T2 frames
and FEF parts from the frame configuration. A T2 frame lasts
``2048 + (N_P2 + L_data) * (N + N_G)`` samples. After every ``CFG_FEFINT`` T2
frames (zero means never) a FEF part of ``CFG_FEFLEN`` samples follows. A P1 is
accepted only inside a gate of plus or minus ``N_G`` samples around its
expected position. The windows of the first symbol after the gate are held
until the P1 decision. Every locked frame starts at its own P1, and the
window base takes up the distance of that P1 from its expected position, so
the windows stay where ``bol_trk`` placed them while the P1 timing wanders
with the level and the paths. Where the windows would then lie more than
``N_G`` from the P1 timing of the frame, they are placed from that timing
instead, which corrects a channel move that ``bol_trk`` read as its alias.
The guard-interval unit specification, section 4.3.1, gives the rule.

The FEF interval and length come from the frame configuration, which
firmware writes from L1. The phase of the FEF parts, the number of T2
frames since the last FEF part, is learned from the FEF P1s that are
decoded. During acquisition ``bol_gi`` counts the decoded T2 P1s since the
last decoded FEF P1, and at lock the flywheel starts from that count. A T2
P1 that is not decoded during acquisition is not counted, so the count can
be one low, and without a FEF P1 since the restart it starts at one, as if
a FEF part had just ended. After lock a FEF P1 decoded inside a gate sets
the count to zero, and every T2 frame started at a gate adds one. A slot is
a FEF slot when the count has reached ``CFG_FEFINT``.

The starting count is a guess, so the phase counts as confirmed
(``gi_fef_ok``) only once a gate has taken a decoded FEF P1, or once the
loaded configuration has checked the last FEF P1 of the acquisition. The
second holds when the first locked frame starts at the first T2 P1 after
that FEF P1, the T2 P1 lies ``CFG_FEFLEN`` after it within the guard, and the
gate of the frame takes the next T2 P1 one frame length on. Without it a
signal with FEF parts would lock no earlier than its fourth T2 frame, and up
to ``CFG_FEFINT + 3`` frames after the first P1, against the three-frame
target. Any other FEF P1 decoded in acquisition or outside a gate does not
confirm the phase, because the flywheel can then be out of step with the
frames. Until the phase is confirmed, a gate
that closes with no decision releases no window, whichever slot the count
gives, and the frame timing waits for the next decoded T2 P1. The samples of
a FEF part whose P1 was missed are therefore never windowed as P2 or data
symbols, and a missed T2 P1 costs one frame of acquisition. ``bol_ctl``
declares lock only with the phase confirmed whenever ``CFG_FEFINT`` is
non-zero (bol_ctl Acquisition and Lock Control, section 5), so at lock
every FEF P1 that is missed falls in a slot that the flywheel knows, and it
rides through the FEF part to the next T2 gate at ``CFG_FEFLEN``. The
guard-interval unit specification, section 4.6, gives the rule.

=====================================  ==========================================
P1 outcome inside the gate             Action
=====================================  ==========================================
decoded T2 P1 of the locked mode       releases the held window, frame restarts
                                       its count from this P1
decoded FEF P1                         cancels every window until the next
                                       T2 P1 gate, loops frozen
missed or failed decode, T2 slot       releases the held window with the current
                                       configuration at gate close, P1 miss
missed or failed decode, FEF slot      cancels windows until the next T2 gate,
                                       P1 miss
missed or failed decode, FEF phase     no window released until the next
not confirmed                          decoded T2 P1, P1 miss
decoded P1 of another FFT size or      re-acquisition (``bol_ctl``)
transmission type
=====================================  ==========================================

4.2.1 Window probe
~~~~~~~~~~~~~~~~~~

The guard-interval grid is not the midpoint of the paths. The metric of an
unequal pair is dominated by the stronger path, so the grid lies near it, and
a -6 dB echo 40 samples after the first path at 1K with a guard of 64 lies
5 to 7 samples past the guard. The first impulse response of the data
symbols comes only after lock. Every T2 acquisition frame is therefore
placed from its own impulse response, measured on its first P2 symbol before
that symbol leaves.

The first P2 window that ``bol_gi`` requests in a probed frame is requested
first as a probe, the same window and tag with symbol type ``STYPE_PROBE``
and a quarter of the symbol's budget. The probed frames are the first frame
that starts once windows are enabled, whatever its bank, and every later
frame whose bank has ``CFG_LDATA`` zero. ``bol_chest`` estimates the probe as
a P2 symbol but sends none of its cells on, and always takes it as the
source of an impulse-response job whose columns are its own P2 pilots. The
job inherits the probe's budget, so the scheduler serves both ahead of the
symbol jobs of other channels. ``bol_trk`` reads the first and last path
from the job at the P2 pilot spacing, requests the window offset as for any
impulse response, and pulses ``trk_probe_done``. ``bol_gi`` requests no other
window of the channel until then, and then requests the same symbol again as
a P2 symbol with the offset in force and the full budget. A ``bol_trk``
request of the probe's frame that arrives after a re-anchor of the frame is
discarded.

The wait ends at ``trk_probe_done`` of the probe's frame, or once the write
index has passed the probe's window start by ``3 MAX_FFT / 2 - 64`` samples,
when the symbol is requested with the offset as it is, so that the transform
can still load it (section 4.3). A frame start during the wait does not drop
the probed symbol or the rest of its frame, which are requested as without
the probe. Only a restart and the windows' disable abandon the wait. The
later frames of the acquisition keep the offset and base of the frame before
them and are probed again, and a locked frame is never probed, because the
data symbols give impulse responses of their own.

The P2 pilots lie three carriers apart, and six in 32K SISO. The probe's
impulse response covers ``N / S`` samples, ``S = P2DX`` (``2 P2DX`` for each
class of a MISO pair), and needs no time filter. Before the probe the
window can lie up to about ``N_G / 2`` from the midpoint of the paths, and a
path beyond ``N / (2 S)`` from the advance is read folded, which would move
the window the wrong way. A probe therefore makes no request that moves the
window by more than ``N / (2 S) - N_G / 2`` samples. A folded reading is off
by ``N / (2 S)`` and is always refused, and a probe is never worse than the
grid. At ``S = 3`` the bound is 106 samples at 1K with a guard of 128. At
``S = 6`` and a guard of ``N / 4`` no probe request is made. A probe also
makes no move of ``N_G / 16`` samples or less. Its response comes from the
P2 pilots of one symbol, whose path midpoint wanders by a few samples
against the time-filtered responses of the data symbols, and so small a
move brings no path of a span below ``7 N_G / 8`` into the guard. The data
responses place the window to a sample after lock.

A probe costs one more transform and impulse-response job in each probed
frame, and it delays the P2 symbols of that frame by its round trip
(transform, estimator pass, impulse-response job and path search). No L1
decode moves to a later frame, so the three-frame target of the first data
cell is kept. At 32K the probe of the frame whose P2 symbol decided the
guard has the least time, 11,328 samples from the guard decision to the
wait bound at a guard of 1/128. Computed from the job lengths of section
5.4, the round trip takes about 200,000 cycles (6,000 samples at 12 MS/s)
with one channel, and with four channels, served ahead of the others behind
one running 32K job, up to 11,313 samples with the slowest estimator pass.
That case lies at the bound, and a probe that reaches it leaves its symbol
where the offset in force places it. In ``make test SUITE=full
TEST=t2_awgn_32k_nch4`` four channels acquire 32K together with no overrun
or deadline event and the first data cell in the third frame, but the run
does not show whether a probe reached the bound, and the slowest alignment
was not built.

The request of a probe is made only while ``ctl_trk_en`` is high, once the CP
check has passed, and only when no integer carrier correction was made from
the probe's own sweep or after it, because its pilots would then lie on the
wrong bins. The P2 job that follows its probe reads the same bins and takes
no part in the CP check when the probe did, so every sweep is made on a
distinct window. A probe that gives no request leaves its frame where the
offset in force places it, on the grid in the first frame. This is the case
for the first probe of an acquisition whose CP check fails on it, and for a
probe that the transform drops.

Two other cures were rejected. Holding back the P2 symbols of the first
frame placed from an impulse response would move the first L1 decode, and
the first data cell, by a frame. A path profile read from the guard-interval
metric needs of the order of a hundred symbol periods to see a -6 dB path,
because the product of two noisy samples has a spread as large as its mean.

4.3 Ring overrun
----------------

A job whose samples would be overwritten before the engine loads them is
dropped. ``bol_fft`` checks this when a job starts its load, from the job's
window start and the channel's ring write index ``ring_widx``, and announces
the drop on ``fo_drop_*``. The drop is counted, raises ``EV_OVERRUN`` and is
reported to ``bol_chest``.

``bol_gi`` requests the window of every symbol however late, so a job that
a stalled port has held back is either loaded or dropped by this check.
``bol_gi`` skips windows itself only while a frame that starts from an old
reference, when windows are enabled, catches up (guard-interval unit
specification, section 4.1).

5 FFT Engine and Scheduler
==========================

5.1 Engine
----------

``bol_fft`` performs forward and inverse transforms of 1K to ``MAX_FFT``
points. Each pass applies one radix-2^2 butterfly per cycle to four samples,
so a pass takes ``N/4`` cycles, and a transform takes ``ceil(log2(N)/2)``
passes, the last one radix-2 when ``log2(N)`` is odd. Complex multiplies take
three pipeline stages. The engine drains between passes.

The working memory is four banks. Each bank is a pair of single-port memories
of ``MAX_FFT/4`` words, one read and one written in each pass. The
address-to-bank mapping puts every group of four samples accessed together, in
every pass, the load and the unload, into four distinct banks (bank = sum of
the base-4 address digits modulo 4, the radix-2 bit weighted by two). A
second set of four bank pairs of 1K words serves jobs of 4K points or less.
Such a job may run between two passes of a larger job, whose data stays in the
large set meanwhile.

The inverse transform swaps real and imaginary parts at load and unload.

5.2 Block floating point
------------------------

Each pass scales by the shift found from the maximum of the previous pass. The
job's block exponent ``fo_exp`` leaves with its output. For input samples
``x[n]`` as loaded (ring integers, or CIR source integers), the output mantissa
``m[k]`` satisfies ``X[k] = m[k] * 2^fo_exp`` to within the transform's
rounding, where ``X[k] = sum x[n] exp(-j 2 pi n k / N)`` for a forward job and
``sum x[n] exp(+j 2 pi n k / N)`` for an inverse job. All arithmetic after the
FFT aligns these exponents, and CSI is computed with them.

5.3 Unload
----------

A job unloads ``JT_NOUT`` bins, one per cycle with no gap, starting at bin
``JT_BIN0`` and counting up modulo ``N``. The first bin carries the label
``fo_k = JT_K0`` and each next bin the label plus one. Data jobs unload the
active carriers in carrier order plus a margin of ``CTL_CPRNG`` carriers on
each side for the CP integer check. Carrier ``k`` (0 to ``K_total - 1``) lies
in bin ``(k - (K_total - 1)/2) mod N``. P1 jobs unload all 1024 bins. CIR jobs
unload their taps. The destination never stalls an unload.

5.4 Scheduler
-------------

The scheduler takes requests of three kinds, P1, data and CIR, from every
channel. A job's deadline is its accept time plus ``JT_BUDGET`` core cycles,
where the requester sets the budget to one symbol time
(``(N + N_G) * CTL_CPS``, the P1 length for a P1 job) and requests the job once
its window has closed. The scheduler serves earliest-deadline first. A job of
4K points or less preempts a larger job at the next pass boundary, and also
interrupts a larger job's load or unload at the next 1,024-word boundary, the
larger job keeping its addresses and destination state. A job is started only
when its destination's room signal is high, so an unload is never stalled.
Jobs of one channel and kind are never reordered.

A completion after the deadline is counted, raises ``EV_DEADLINE`` and is
checked by a concurrent assertion that is enabled in every test whose output
ports are always ready.

A ``ch_flush[c]`` pulse (channel restart) removes the channel's queued jobs and
aborts its running job. Output beats carry the job's generation ``JT_GEN``,
and every destination ignores beats whose generation differs from the
channel's current ``ctl_gen``.

The budget at four channels, 12 MS/s and the shortest guard is given below
(D, the drain of one pass, taken as 32 cycles).

=================================  ========  ====================  =========  ===============
Job                                Load      Passes                Unload     Cycles
=================================  ========  ====================  =========  ===============
32K data, forward                  8,192     8 x (8,192 + D)       27,841     about 102,000
16K CIR, inverse (32K, Dx = 3)     16,384    7 x (4,096 + D)       16,384     about 62,000
1K data, forward                   256       5 x (256 + D)         853        about 2,600
512 CIR, inverse (1K, Dx = 3)      512       5 x (128 + D)         512        about 1,800
1K P1, forward                     1,024     5 x (256 + D)         1,024      about 3,500
=================================  ========  ====================  =========  ===============

With load and unload interruptible every 1,024 words, a 1K job arriving while
a 32K job runs waits at most one 8,224-cycle pass. Three 1K data jobs and their
CIR jobs then need about 8,224 + 3 x (2,600 + 1,800) = 21,400 cycles against a
1K symbol of 34,400 cycles.

6 Post-FFT Processing
=====================

6.1 Two passes
--------------

Each channel processes a symbol in two passes. The unload pass runs at one
cell per cycle as the engine unloads. ``bol_trk`` accumulates the CP power
pattern over the integer-offset candidates and the CP phase against the
previous symbol, and stores this symbol's CP values. ``bol_chest`` forms the
least-squares estimate at every pilot, writes it to the pilot memory, and
writes every active cell to a free slot of the data delay. At the end of the
unload ``bol_trk`` gives the symbol's CPE on ``trk_cpe_*``.

The equalization pass of a symbol starts once the pilots that its time filter
needs are in the pilot memory, or once the frame has no later symbol to give
them. It reads the symbol's cells from the data delay in carrier order and runs
at a sustained rate of at least one cell every four cycles. ``bol_chest``
rotates every pilot observation to the window and CPE of the symbol being
equalized, time-filters it, interpolates in frequency with the selected Wiener
bank and passes each carrier on ``ce_*``. The Wiener coefficients are real, so
they fit a delay profile centred on zero. Each pilot column is therefore
turned by ``2 pi k CTL_WADV / N`` before the interpolation, which centres the
channel that the window places around ``CTL_WADV`` (section 4.2), and the
estimate is turned back after it. The turn is the same for every symbol and
does not follow the measured paths, because the window itself is moved to
put their midpoint there. ``bol_eq`` equalizes, ``bol_cell``
keeps data cells only.

6.2 Time filter
---------------

In non-causal mode (``Dy`` up to 4) each pilot column is interpolated
linearly between the observations on either side of the symbol. The pilot
memory keeps two observations per column plus a third bank for P2 and
frame-closing pilots. In causal mode (any ``Dy`` up to 16) each column keeps a
per-pilot recursive estimate with coefficient ``2^-CFG_ALPHA``.

``bol_chest`` raises ``dat_room`` only when a data-delay slot is free and the
next unload overwrites no observation or estimate that a symbol waiting for
its equalization pass, or a CIR job not yet loaded, still needs. The rule is
derived from ``Dy``, the filter mode and the third bank, so a stalled output
port holds jobs back instead of corrupting a waiting symbol. A data job that
carries ``JT_DISC`` breaks the symbol sequence, so ``bol_fft`` starts it only
when the data delay is empty (``dat_empty``) and releases the waiting symbols
meanwhile (``dat_break``).

The data delay has four slots of ``K_max`` cells per channel, three symbols
waiting and one being written. The requirements give a three-symbol delay.
Three slots deadlock at ``Dy = 4``, because the oldest symbol frees its slot
only after the pilots of the symbol that would be written into it have been
unloaded, and the CPE of that symbol is known only at the end of its own
unload.

P2 and frame-closing symbols are equalized by frequency interpolation of their
own pilots. Because P2 pilots are spaced differently from scattered pilots, a
P2 symbol uses Wiener bank ``CFG_WBANK + 1`` (modulo 8), and firmware loads
coefficients for the P2 spacing there and treats that bank as in use. The P2 estimate is the earlier observation of every column for the
first data symbols of a frame. At the end of a frame the waiting symbols are
released. They take the frame-closing estimate as their later observation
when the frame has one, and hold their latest observation when it has none.

On a dropped job (``fo_drop_*``) or a channel restart, the waiting symbols are
first released as at a frame end, holding their latest observations, and the
filter history restarts only after they have been equalized. The channel's
next symbol carries ``JT_DISC``, and the cell mapper puts the discontinuity
flag on the next symbol of each port (interface specification, section 3.2).

Whatever ends the epoch of a waiting symbol (a frame end, a drop, a restart,
an unload that does not follow the last one, or a DVB-T partial frame), the
symbol keeps for its pass the P2 estimate, the later observations and the
closing estimate that its own epoch gave it, and takes nothing from the
epoch that follows. A column for which the epoch holds no observation is
zero. A data symbol with such a column gives no impulse response, so no
window request follows from it, and it leaves with ``ce_gap`` set. Its cells
then carry the CSI-invalid flag with a CSI of zero, so a decoder that weights
cells by CSI erases them, and it leaves the noise estimate and the MER table
of ``bol_eq`` unchanged.

6.3 Output
----------

The output mux interleaves channels cell by cell, with ``TID`` giving the
channel, so a long symbol on one channel never blocks another. Within a
channel, cells leave in carrier order and ``TLAST`` closes each symbol.
Backpressure from either port stops the equalization pass, then fills the data
delay, then holds that channel's FFT jobs, and finally overruns its ring. No
cell is lost before the ring overruns.

A restart ends a generation. The symbols that ``bol_chest`` releases at the
restart are still equalized, so their data-delay slots are freed, and
``bol_cell`` accepts every beat of an older generation at once and drops it.
It also drops the old cells in its classifier stage, last-cell holds and
output FIFO, so no cell of the lost frames leaves the unit after the restart
pulse, with the output ports stalled or not. Only a cell already offered on a
port stays there until accepted, as AXI4-Stream requires (bol_cell Cell
Mapper and Output Mux, section 3.6).

The generation ``ctl_gen`` is two bits wide, and no generation value is
reused while a symbol of it may still be in the channel. ``bol_ctl`` keeps
two rules for this (control unit specification, section 2):

* RESTART is left only when the channel is drained, the condition that
  ``bol_csr`` already forms for its bank release (``csr_drained``: every
  channel-estimator slot free, no estimator output valid and no symbol
  between the estimator and the cell mapper). The restart pulse flushes the
  channel's FFT jobs, so nothing of an older generation is left anywhere
  after RESTART.
* ``ctl_gen`` steps on entry to RESTART only if RESTART was left since the
  last step. A RESTART that is abandoned before it is left (``CTL_RUN`` low,
  then high again) issues the restart pulse again with the same generation,
  which has no symbol because no window, P1 or CIR job is made in RESTART.

At most two generations therefore exist in a channel at any time, the
current one and, while RESTART lasts, the one before it. A wrap needs four,
so old cells can never pass as current, however fast restarts follow each
other. A checker bound to ``bol_demod`` asserts this on the datapath of
every channel in the top-level tests. A transform unload beat or an
equalized cell whose generation is not the current one must carry the
generation before it, and may appear only between the step and the end of
RESTART. The price is the RESTART time, which grows from ``RESTART_CYC`` to the
drain of the symbols that the channel estimator releases at the restart. That
drain is bounded by the equalization of four data-delay slots at one carrier
every four cycles (section 6.1), because ``bol_cell`` takes old beats at once
whatever the state of the output ports. For 32K symbols of 27,841 carriers
this is at most 445,456 core cycles (1.11 ms), and the three symbols that
wait at lock take about 334,000 cycles (0.84 ms). A restart requested during RESTART
changes nothing, as before. The drain is read only after the settle time of
RESTART (at least ``RESTART_CYC`` cycles), by which time the estimator has
taken the restart. A drain condition that never comes would hold the
channel in RESTART, which the control unit's bound checker flags after
524,288 cycles.

6.4 Centre carrier and image after the transform
------------------------------------------------

At a zero carrier offset the blind DC and IQ loops of ``bol_adc`` converge to
the ADC errors plus the signal's own line at DC and its own improperness,
because the pilots are real and repeat every frame (bol_adc ADC Front End,
sections 2.2 and 2.3). The line is about 11 dB below one 1K carrier and 4 dB
above one 32K carrier, and the image it leaves was measured 36.5 dB below the
signal at 2K (``t2_mer_noiseless_2k``). No loop bandwidth removes either, so
both are measured after the transform, the line against the known pilots and
the image on the mirror pairs of data cells. The centre-carrier correction
below is built and acts on every frame, acquisition frames included. The
image measurement at the end of this section drives the IQ loop of
``bol_adc`` in lock, while the derotator frequency is close to zero.

The centre carrier ``c = (K_total - 1) / 2`` of a symbol is received as
``Y_c = H_c X_c + D``. ``D`` is the part of the line that the loop removed,
turned by the derotator, and it stays constant while the carrier word, the
window offset and the DC estimate hold. ``bol_chest`` measures ``D`` on the
equalization pass of a symbol and subtracts the average of its measurements
from the centre carrier on the unload pass of every later symbol, before the
least-squares estimate and before the cell enters the data delay, so the
Wiener interpolation never sees the line. The correction runs per channel in
a file of its own (channel estimator specification, section 3.12).

A symbol is measured when its centre carrier is a pilot on a pilot column.
``H_c`` is interpolated from the time-filtered columns one to six steps away
on either side of ``c``, each turned to the delay centre relative to ``c``
(section 6.1), with fixed twelve-point Lagrange weights. In MISO the steps are
``2 S``, so only the columns of the class of ``c`` are used (section 6.5). The
residual ``Y_c - H_c X_c``, plus the value already subtracted from that cell,
is averaged with a gain of ``2^-ceil(log2 n)`` for the ``n``-th measurement,
down to ``2^-CTL_CCSH``, which follows a running mean within a factor of two.
It is neither measured nor applied with the CPE turn, because ``D`` does not share
the common phase of the signal, and an average turned by the CPE would lag
behind the residual carrier offset. The average is kept at a block exponent
of its own and aligned to the exponent of each symbol. ``CTL_CCEN`` enables
the correction and is taken per symbol at its unload, and the average is
cleared by ``ctl_restart`` and while ``CTL_CCEN`` is low. Only symbols of the
current generation are measured, so the symbols released at a restart do not
reload the cleared average. The unload bus passes one register in
``bol_chest`` before the unload pass, and the subtraction is made on the way
into that register, because the input paths of the unload pass already
missed the clock without it. ``ctl_restart`` and ``ctl_gen`` pass the same
register on their way to the unload pass and the slot control, so a restart
meets the beats in the same cycles as before.

The built correction differs from the reviewed design in four points, each
for the reason given:

* The line is measured on the equalization pass, not on the unload pass. On
  the unload pass only the pilots of the same symbol are at hand, ``Dx Dy``
  carriers apart, while the time-filtered columns ``Dx`` apart, aligned to
  the exponent, window and CPE of the symbol, exist only on the equalization
  pass. The subtraction still acts on the unload pass.
* The weights are fixed twelve-point Lagrange weights, not a Wiener row of
  the active bank computed without the centre column, because the host loads
  no such row. On the turned columns a path ``tau`` samples after the window
  advance leaves an error 48 dB below the path at ``2 pi S tau / N = 1.18``
  (a 0 dB echo at 32 samples at 1K with ``S = 6``). Six points left 20.5 dB.
  A path beyond about ``N / (3 S)`` samples after the window advance is not
  interpolated, and the line is then measured with a bias (channel estimator
  specification, section 3.12).
* Only P2, frame-closing and DVB-T symbols are measured. The columns of a T2
  data symbol can take the estimate of a P2 unloaded before the average was
  valid, and that estimate carries the line through the Wiener
  interpolation.
* The acquisition frames are measured and corrected as well. Their P2
  symbols leave on the L1 port and count in the P2 MER, and with the locked
  frames alone corrected their centre carriers stayed at 20.5 dB in
  ``t2_mer_noiseless_1k``. The DC loop is still gearing in acquisition and
  the line moves from frame to frame, so the first measurement of every
  acquisition frame and of the first locked frame restarts the gear of the
  average. The P2 symbols of the frame in which windows start are
  transformed before the CP check of ``bol_trk`` (section 7), so after a
  wrong integer offset their centre cell carries another carrier. They are
  rotated by the fractional step made at the guard found, so they no longer
  carry the P1 fraction error, unless that step waited for the CP result.
  They are measured, because at the sizes where P1 leaves no integer error
  their measurement is far better than none, and the first measurement of
  the next frame loads the average afresh, so what they left lasts one
  symbol into that frame. ``bol_chest``
  does not see the carrier word and takes that frame from the job tag, where
  the first job of a generation carries ``JT_DISC``. The average is not
  cleared on a later integer correction or pull-in of ``bol_trk``. One made
  at lock (``ctl_cp_en`` is high in LOCK) leaves the old average to decay, in
  35 measurements for 40 dB with ``CTL_CCSH`` 3 (channel estimator
  specification, section 3.12). Where the fractional step waits for the CP
  result at 16K and 32K, whose frames have one P2 symbol, the frame after
  the one in which windows start can still precede it.

No inhibit is built for channels with a path beyond about ``N / (3 S)``
samples after the window advance, and ``D`` is not measured from data cells.
On such channels ``CTL_CCEN`` must be low, because the average converges to a
bias of up to about 1.15 ``|H_c|`` (DVB-T 2K, guard 1/4, 0 dB echo at 461
samples).

The image is measured after the transform, not by a blind estimator on
the samples. At a zero carrier offset every second-order statistic of the
samples that a blind loop can form contains the mirror products of the
pilots, which are fixed from frame to frame, so no blind estimator on the
samples is unbiased for a T2 signal. After the transform the image of
carrier ``m`` falls on carrier ``2c - m`` when the carrier offset is zero,
the one case in which the blind loop is biased. The error is the correlation
``Y_k Y_(2c-k)`` over the mirror pairs of data cells of a data symbol,
normalized by their power. Their QAM cells are independent and ``E[X^2]``
is zero, so the correlation is zero exactly when the image is, and no
channel estimate enters it. Pilot pairs are left out because their products
are fixed, and P2 symbols because their L1 cells are BPSK and repeat every
frame. The measurement replaces ``E[s^2]`` as the error signal of the IQ
loop of ``bol_adc``, so the correction itself stays in the front end. The
loop integrates its error to zero, so the scale of the measurement sets only
the loop gain.

The measurement is made by ``bol_chest_image`` in ``bol_chest`` (channel
estimator specification, section 3.13). The data delay holds every cell of
a symbol until its equalization pass, and the pass reads its slot at most
once in four cycles, so the unit reads the pairs ``k`` and ``K_total - 1 - k``
for ``k < c`` from the slot being equalized in the cycles that neither the
pass nor an unload takes. A pair counts when both cells are of the data
class. The sums are

``E = 2 sum(Y_k Y_(2c-k)) / sum(|Y_k|^2 + |Y_(2c-k)|^2)``

over the counted pairs, an estimate of ``E[r^2] / E[|r|^2]`` of the data
part of the derotated samples ``r``, because the transform maps
``sum(r_n^2)`` onto ``sum(Y_k Y_(-k))``. ``|E|`` is at most one, and the
quotient is formed by restoring division, one bit a cycle, with no divide
on signals. Cells carry the block exponent of their symbol, which cancels
in ``E``.

The derotator of ``bol_rsmp`` multiplies the front-end output ``s`` by
``exp(-j phi)``, so ``E[r^2] = E[s^2] exp(-2 j phi)``. The report is
therefore turned by ``+2 phi``, with ``phi`` the carrier phase of
``bol_rsmp`` (``rsmp_phase``, section 11.10) at the end of the division.
Between the samples of the symbol and the report lie ``D`` symbol periods,
estimated from the data delay and not measured at up to eight at 1K and
three to five at the larger sizes. At the derotator frequency ``f_d`` the
turn is then wrong by

``theta = 4 pi f_d D N (1 + G) / f_s``

with ``f_s`` the elementary rate and ``G`` the guard fraction. The image
mode of ``bol_adc`` is a loop with a delay of ``D`` reports whose error is
turned by ``theta``. It is unstable at any gain once ``|theta|`` reaches 90
degrees, and below that its gain must stay under
``2 sin((pi/2 - |theta|) / (2 D + 1))``. The turn error grows with the
symbol duration in seconds, not in samples, so the gate scales with the
elementary rate as well as with the size. The report is marked usable only
while ``|f_d|`` is below ``2^(23 - log2 N - s_r - s_d)`` units of
24 MHz / 2^32. The rate shift ``s_r`` counts the doublings of ``CTL_NOMT``
above its 8 MHz value of 2.625, rounded up and limited to 3 (0 for 8 MHz and
wider channels, 1 for 7, 6 and 5 MHz, 3 for 1.7 MHz). The delay shift
``s_d`` is 1 at 1K, whose reports lag by up to eight symbols, and 0 at the
larger sizes. ``s_r`` is taken from the upper 16 bits of ``CTL_NOMT``, so that a value
rounded up at 8 MHz keeps the full gate, and ``f_s 2^(s_r)`` is then at
least 64/7 MHz, within 0.01 %, for every
``CTL_NOMT`` below 16, the largest the field holds, so at the edge of the
gate with guard 1/4 ``theta`` is at most 23.1 degrees with five symbol
periods and 18.5 degrees with eight at 1K. The gain limits for these are
0.21 and 0.15, above the start gains of ``2^-3`` and ``2^-6``. The
frequency is that of ``rsmp_stat`` (bits 31:0, the upper 32 bits of the
word). The table below gives the gate at 8 MHz and the worst ``theta`` at
the edge of the gate, guard 1/4, for each size and channel bandwidth, with
the figure of the unscaled gate ``2^(23 - log2 N)`` at 8 and 1.7 MHz for
comparison.

=====  ===  =========  ======  ======  ======  ======  =======  ===============
Size   D    Gate at    8 MHz   7 MHz   6 MHz   5 MHz   1.7 MHz  Unscaled gate,
            8 MHz                                               8 / 1.7 MHz
=====  ===  =========  ======  ======  ======  ======  =======  ===============
1K     8    22.9 Hz    18.5    10.5    12.3    14.8    11.4     37 / 183
2K     5    22.9 Hz    23.1    13.2    15.4    18.5    14.3     23 / 114
4K     5    11.4 Hz    23.1    13.2    15.4    18.5    14.3     23 / 114
8K     5    5.72 Hz    23.1    13.2    15.4    18.5    14.3     23 / 114
16K    5    2.86 Hz    23.1    13.2    15.4    18.5    14.3     23 / 114
32K    5    1.43 Hz    23.1    13.2    15.4    18.5    14.3     23 / 114
=====  ===  =========  ======  ======  ======  ======  =======  ===============

The angles are in degrees. The gate halves at 7, 6 and 5 MHz and is an
eighth of the 8 MHz gate at 1.7 MHz (2.86 Hz at 2K). Outside the gate the
image does not fall on the mirror carrier at a fixed phase, and the bias of
the blind loop turns at ``2 f_d`` and is averaged out by its time constant,
so the blind error stays in use. The unscaled gate, built first, gave 37
degrees at 1K at 8 MHz and 114 to 183 degrees at 1.7 MHz, where the image
mode would have grown the image while locked. Turning each report by the
derotator phase at the centre of its symbol window would remove ``D`` from
``theta`` and keep the wider gate, but that phase would have to travel with
the symbol from the window through the FFT job and the unload to the data
delay. It is not built.

One report per data symbol crosses to ``bol_adc`` of the same channel on
``chest_img_*`` (section 11.10), one core cycle long, about 40 cycles after
the last pair has been read. Both units run on the core clock, so nothing is
synchronized. ``bol_adc`` takes a report only while ``ctl_out_en`` is high
(LOCK), ``CTL_IQ_EN`` is set and ``ctl_fe_freeze`` is low. A usable report
enters the image mode, in which the IQ loop integrates the reports and no
longer the blind error, and an unusable one returns the loop to the blind
error. The coefficients carry over both ways. Each report adds
``Re(E) 2^-s_i`` to ``g`` and ``Im(E) 2^-s_i`` to ``p``, the signs of the
blind loop, with a gear of its own counted in reports. On entry to the image
mode ``s_i`` is ``16 - log2 N`` (at least 3), held for four time constants
(``2^(s_i + 2)`` reports), and then grows by one after every ``2^(s_i)``
reports up to ``CTL_IQ_SH + 12 - log2 N`` (at least the start value). The
cases are listed below.

==============================  ==============================================================
Case                            Effect on the IQ loop
==============================  ==============================================================
T2 data symbol, SISO or MISO    measured when its bank has a non-zero ``CFG_LDATA``. In MISO
                                the Alamouti cells on mirror carriers are different data cells
                                and stay uncorrelated.
T2 data symbol of an            not measured, because the classes of an acquisition bank mark
acquisition bank                no continual pilots and their fixed products would bias the
(``CFG_LDATA`` zero)            measurement
DVB-T symbol                    measured, every DVB-T symbol being a data symbol. Continual
                                and scattered pilots and TPS cells are left out.
P2 and frame-closing symbols    not measured, no report
before lock                     reports are made but ignored, the loop stays blind
restart                         the image mode ends and the loop is blind until the next
                                usable report in LOCK. A walk or division in progress is
                                dropped, and symbols of an older generation, released at the
                                restart, are not measured.
``CTL_IQ_EN`` low or freeze     reports ignored, the image mode ends with the enable
derotator frequency outside     report unusable, the loop returns to the blind error
the gate
==============================  ==============================================================

The time constant of the image mode is ``2^(s_i)`` data symbols. At the
tracking shift it is ``2^(CTL_IQ_SH + 12 - log2 N)`` data symbols of
``N (1 + G)`` elementary samples, the same at every size, 0.52 s at
``CTL_IQ_SH`` 10 and guard 1/8 on an 8 MHz channel, against 0.35 s for the
blind loop at 48 MHz, and longer by the share of P2 and closing symbols in
the frame. At the start shift it is 8.1 ms from 1K to 8K, 16 ms at 16K and
32 ms at 32K (guard 1/8). The loop delay, estimated from the data delay
and not measured, is up to eight reports at 1K and three to five at the
larger sizes, so the start gains of ``2^-6`` at 1K to ``2^-3`` from 8K keep
the product of gain and delay below 0.7, and below the limit of the loop
turned by the worst ``theta`` of the frequency gate above (0.15 at 1K and
0.21 at the larger sizes).
The loop jitter is set by the noise of one report, about ``1 / sqrt(n)``
for ``n`` data pairs of noiseless QAM cells, and by the gain. The table below
gives it as the image that it leaves, ``20 log10(sqrt(2^-s_i / 2) / (2
sqrt(n)))``, computed and not measured, with ``n`` the data pairs of a data
symbol of PP1 (the fewest of any pattern) from the project's classifier
tables.

=====  ==========  ==========  ==========  ============  ==========  ==============
Size   Pairs       Image at    Start       Image at      Tracking    Image at the
       ``n``       ``s_i``     shift       the start     shift       tracking
                   = 3                     shift         (10)        shift
=====  ==========  ==========  ==========  ============  ==========  ==============
1K     339         -43.4 dB    6           -52.4 dB      12          -70.5 dB
2K     684         -46.4 dB    5           -52.4 dB      11          -70.5 dB
4K     1,365       -49.4 dB    4           -52.4 dB      10          -70.5 dB
8K     2,725       -52.4 dB    3           -52.4 dB      9           -70.5 dB
16K    5,454       -55.4 dB    3           -55.4 dB      8           -70.5 dB
32K    10,909      -58.4 dB    3           -58.4 dB      7           -70.5 dB
=====  ==========  ==========  ==========  ============  ==========  ==============

The start shift is a compromise between removing the image that the blind
loop left at lock within the first frames and this jitter. A start shift of
3 at every size was run first. In ``t2_mer_noiseless_1k`` it took the image
of the front-end tap from 51 dB to 38 dB below the signal within a
millisecond of lock, as the jitter of the table predicts, and at 2K it
brought the image from 39 dB to about 50 dB within 5 ms of lock.

6.5 MISO
--------

In a symbol whose configuration bank has ``CFG_MISO`` set, two transmitters
send the frame. The second sends the Alamouti pair ``(-conj(x_B), conj(x_A))``
in place of the data cells ``(x_A, x_B)``, and every pilot of the first
transmitter with the extra sign of section 11.9. A pilot column of spacing
``S`` therefore observes ``H1 + H2`` when its index ``floor(k / S)`` is even
and ``H1 - H2`` when it is odd. The sign depends on the carrier only, so a
column keeps its class in every symbol, and the pilot memory, the time filter
and the data delay work exactly as in SISO. MISO needs no RAM beyond the SISO
sizes of section 9.

The eight taps of the Wiener window alternate between the two classes. The
frequency interpolation sums them apart, the four taps of the class of the
carrier's own column (``A``) and the four of the other class (``B``), and
gives ``H1 = (A + B) / 2`` and ``H2 = (-1)^j (A - B) / 2``, with ``j`` the
index of the column at or below the carrier. The host loads MISO
coefficients into the bank, in which each class of taps is an interpolator
of its own class of columns at twice the pilot spacing. A pilot leaves with
the channel through which it was received (``A``) as its estimate, so the
noise residual of ``bol_eq`` needs no MISO case. The channel estimator
specification, section 3.11, gives the details.

The impulse response of a MISO symbol is taken per class, because each
class is sampled at ``2 Dx`` and supports only half the SISO span. The unit
sends two CIR jobs for the symbol, the columns of even index (``H1 + H2``)
and then those of odd index (``H1 - H2``), each packed in column order and
padded with zeros to ``M2``, the least power of two at or above the number
of columns of the class and at least 512. The second job is requested once
the first has loaded, and it carries ``JT_K0 = M2``, so its taps are
labelled ``M2`` to ``2 M2 - 1`` and the pair reads as one run of ``2 M2``
labels. A path of delay ``tau`` lies at tap ``tau 2 Dx M2 / N`` in both
jobs, with no copy. ``bol_trk`` applies the window rule of SISO (tracking
specification, section 3.8) with the spacing ``2 Dx`` and the job size
``M2`` for a job whose bank has ``CFG_MISO`` set. It reads the taps of both
jobs of the pair modulo ``M2`` around the same centre tap, forms the peak and
the earliest and latest tap of each level over both jobs, so the first and
last paths are those of either transmitter even when the two cancel in one
class (equal paths in antiphase), and places their midpoint ``CTL_WADV``
samples after the window start. The window request follows the last tap of
the odd job. The spacing ``2 Dx`` is carried on six bits, which holds for
every T2 pilot pattern (``Dx`` of 24 at most). The capture keeps both jobs,
and the host forms ``|h+|^2 + |h-|^2``, which is ``2 (|h1|^2 + |h2|^2)``.

Each class job spans ``N / (2 Dx)`` samples, 170 at 1K and ``Dx = 3``, and
its taps are read as delays within half that span on either side of
``CTL_WADV``. A pair of paths further apart than the class span is folded,
and the rule then places the window from the folded delays. The rule holds
only once the window has been placed from an impulse response, because the
acquisition window follows the P1 timing.

At 1K and ``Dx = 3`` each class has 143 columns, so ``M2`` is the minimum of
512 and a MISO symbol costs two 512-point CIR jobs where a SISO symbol costs
one. The budget of section 5.4 then becomes 8,224 + 3 x (2,600 + 2 x 1,800)
= 26,800 cycles against the 1K symbol of 34,400 cycles. Where the SISO job
is larger than 512 points, ``M2`` is half its size and the pair costs about
as much as the SISO job.

The frequency
correlation of the delay spread is taken within each class, between columns
two apart (``2 Dx / T_U``), and the sums of both classes are added, so the
delay spread stays defined when the transmitters cancel in one class.

A switch between SISO and MISO is a change of ``CFG_MISO`` in the
configuration, so it takes effect with the bank at a frame start (section
8.1). Every post-FFT unit reads ``CFG_MISO`` from the bank named in the tag
of the symbol it processes, and no symbol of the old frame is processed in the
new mode. The P1 of the first frame in the new mode carries the other S1
(T2_SISO or T2_MISO) with the same S2, and ``bol_ctl`` keeps lock on it
rather than restarting. The acquisition, the window and the loops stay as
they are, because the FFT size and the guard do not change, and the bank is
the only carrier of the mode (control unit specification, section 4).

A correction that interpolates the channel at one carrier from the pilot
columns around it, such as a correction of the centre carrier, must take in
MISO only the columns of that carrier's own class (``c - 2S`` and ``c + 2S``
and further), because the columns at ``c - S`` and ``c + S`` carry the other
class.

7 Acquisition and Tracking
==========================

``bol_ctl`` runs the acquisition sequence of a T2 channel.

1. ``ctl_restart`` returns the derotator, Farrow and loop integrators to their
   programmed nominal values and increments ``ctl_gen`` (section 6.3 gives
   the rule that keeps a generation from being reused). The AGC returns to
   its nominal word and acquires with the fast loop constant. The DC and IQ
   loops of ``bol_adc`` describe the ADC, so a restart keeps their estimates
   and gear. They converge once, in about 0.35 s after a core reset or after
   firmware clears and sets their enables, and P2 and data cells measured
   earlier carry the centre-carrier and image errors of the present gear
   step (bol_adc ADC Front End, sections 2.2 and 2.3).
2. ``bol_p1`` runs on the elementary-rate stream. An SFN echo splits the
   correlation peak into two parts, and each step of the detector uses both.
   A detection starts when the normalized metric reaches ``CTL_P1THR``, or on
   the area condition, which catches two parts that each stay below the
   threshold. The area condition holds when the maxima of the last 256
   complete groups of four metric samples sum to at least 72 times
   ``CTL_P1THR`` and one of them reaches 3/4 of it. The area sum starts from
   zero at reset, at every clear and after every detection, and subtracts a
   leaving group only once 256 groups have been written, so it never uses
   history written before. The guard group keeps the area sum from raising
   false alarms on noise. The coarse timing is the centre of the
   region above a fraction of the maximum, which lies between the paths when
   both parts reach it. Part A is transformed from the start of that region
   instead, which lies on the first path when its part reaches it. A window
   there holds all of the first path and never nulls a carrier, whereas a
   window half-way between the paths of a 0 dB echo cuts both. The frame
   timing stays on the centre and gives the frame start, while the
   acquisition windows are placed on the guard-interval grid of step 4
   (section 4.2). A P1
   whose samples or decision fall in the burst mode of the AGC, while the
   ADC clips after a hot return, is reported as a failed decode (bol_p1 P1
   Detector and Decoder, section 2.8). The fractional offset is the angle of
   the metric-weighted phasor sum of the combined correlator output over the
   samples above half the threshold, because the angle at the maximum alone
   is biased where the parts overlap. A detection that collects no such
   sample, as after an area trigger that comes once the peak has passed, is
   dropped without a report. P1 events seen before step 1 has settled are
   discarded.
3. The 1K transform of part A gives the integer offset and S1/S2. The
   range is plus or minus 64 P1 spacings of integer part with any fraction,
   and the search runs over plus or minus 65, because a fraction near one
   half can wrap to the other sign and leave a residual of 65 spacings. Each
   bin's power is limited to ``CTL_P1LIM`` times the mean bin power before
   both correlations. S1 and S2 are correlated from the differential products
   of consecutive P1 carriers and from the second-order products that skip
   one carrier, each summed per carrier gap, so that a carrier nulled by an
   echo still leaves the product of its neighbours. A product takes part only
   where every pattern bit it carries belongs to the field decoded.
   ``bol_ctl`` sets ``ctl_frq_off`` to the measured offset times
   ``CTL_P1SP``. Windows that start before this load took effect are not
   issued (section 4.2).
4. ``bol_gi`` confirms the guard among the host-listed hypotheses, using the
   FFT size from S1/S2. At 16K and 32K it correlates at lags around ``N``
   as well as at ``N``, because a sampling offset of 50 ppm moves the guard
   copy by 0.8 samples at 16K and 1.6 at 32K, where the correlation at ``N``
   alone falls below the threshold. The lag of the guard found, refined
   from the magnitudes at its neighbours, is a coarse sampling offset, and
   ``bol_rsmp`` starts the sampling loop from it, so the sampling pull-in
   of step 5 begins within a few ppm of the offset at 32K (4.3 ppm up to
   60 ppm without noise). The guard-interval unit specification (section
   3.4) gives the figures. A run of hits over 13 symbol periods decides the
   guard at every size. At 16K and 32K that takes longer than the first
   three frames after the first P1 allow for the first data cell, so a T2
   guard of these sizes is also decided on the guard of one P2 symbol,
   which starts 2,048 samples after its P1. The correlation of that guard
   with its copy is measured from the P2 start to each listed guard, and
   the guard found is the one after which the correlation stops. The P2
   symbol of the first P1 was written before the P1 offset took effect, so
   the decision is made on the P2 symbol of the next frame, 2.5 ms (16K) or
   4.4 ms (32K) after its P1, which is also the first frame whose L1 the
   windows deliver. Where that decision is refused, for example under a
   0 dB echo whose half-level correlation spans a whole segment between
   two listed guards, the run decides as before (guard-interval unit
   specification, section 3.5).
5. Windows start. ``bol_trk`` runs the CP integer check and corrects any
   residual integer offset through ``trk_frq``. The acquisition windows are P2
   symbols, which have no continual pilots, so in a P2 symbol the check and
   the products use a fixed subset of the P2 pilots instead (section 11.9).
   The windows after the P2 symbols of a frame are data-type symbols of the
   acquisition bank, whose ``CFG_LDATA`` is zero. Their pilot pattern is not
   known before L1, so they have no pilot set in any unit. They give
   ``bol_trk`` no products and no CP result, and the P2 symbols before and
   after them form no pair across them.
   Because that subset repeats every ``CFG_P2DX`` carriers, firmware limits
   ``CTL_CPRNG`` to ``floor((CFG_P2DX - 1) / 2)`` for a T2 channel (2 at a
   P2 spacing of 6, 1 at 3), which covers the residual that P1 leaves.
   The fractional residual is removed in one step before any window is
   transformed. The step is needed because the P1 fractional offset is
   measured in P1 spacings of ``N / 1024`` carriers, so its error grows
   with the FFT size (0.013 spacings is 0.42 carriers at 32K), and the
   tracking gains would take hundreds of symbols to remove it. It takes the
   angle of the guard-interval correlation that ``bol_gi`` forms during the
   guard search, each sample's sum at its best lag (``N`` from 1K to 8K,
   ``N - 2`` to ``N + 2`` at 16K and 32K), which measures the fraction
   directly within half a carrier. ``bol_trk`` makes it through ``trk_frq``
   when the guard is found, in step 4, at every size. The guard search runs
   after the P1 offset has taken effect, so the angle and the CP check
   measure the same residual.
   Windows start from the last decoded P1, so the first windows issued are
   the P2 symbols of that frame that the ring still holds, written before
   the step. These are the symbols that the L1 decoder reads first.
   ``bol_trk`` therefore reports the step to ``bol_gi`` (section 11.5),
   which rotates every transform read of a sample older than the step
   index by the phase that the corrected carrier word would have given it,
   so those windows reach the transform as if derotated with that word
   (bol_gi Guard Interval, section 2.3). Transform reads wait while the
   step is formed, at most 400 cycles. The rotation was chosen over
   holding those symbols back, which would move the first L1 decode by a
   frame. Without it those symbols leave on the L1 port with the whole P1
   fraction error (with the step made after the CP check, 20.8 to 21.1 dB
   in ``make test SUITE=full TEST=t2_mer_noiseless_4k`` and 15.2 to 15.4 dB
   in ``t2_mer_noiseless_8k``, against 40 dB). The CP check then decides the
   integer only, on windows that carry the integer part of the residual
   alone, and the integer correction follows through ``trk_frq``. The
   rotation covers the fractional step only, so P2 symbols transformed
   before an integer correction still carry it, and after an integer
   correction a pair must come from windows whose samples were derotated
   after it. A step taken from a pair of ring windows once left
   ``cp_step_half_1k`` 0.08 carriers off for the rest of the run, because
   the FLL gains cannot pull that error in within a few frames.
   Where no guard-correlation beat was taken by the guard found, or the
   loops were frozen then, the step waits for the CP result and is not
   reported to ``bol_gi``. At 16K and 32K it is then made from the guard
   correlation, and from 1K to 8K, where a frame has two or more P2
   symbols, from the CPE step of one pair of consecutive P2 symbols, with
   the angle settling the alias where it was measured by then. The pair
   step repeats every ``N / (N + N_G)`` carriers and is unambiguous within
   half that, and the guard-correlation angle gives the fraction modulo one
   carrier. The side of a guard-correlation step near half a carrier made
   after the CP result, and of a pair step when no guard correlation was
   measured, is taken from the CP power of the carriers next to the integer
   result. That power lean is not reliable on the P2 pilots of one symbol
   at 1K, where near half a carrier the pilot bins exceed the others by
   about a tenth. The timing integrator is set from the drift of one pair,
   then from that of the next pair windowed at the new rate, and then from
   the mean drift of up to 32 symbols, because the sampling loop gains would
   leave a 50 ppm offset to the window for thousands of symbols and a T2
   acquisition frame can give a single pair (bol_trk Tracking, section 3.9).
   ``ctl_cp_en`` is high in this step only, because later
   acquisition windows can straddle the next P1 and would give a false
   integer offset. The sampling offset is measured from the phase difference
   of CP products ``CTL_CPDIST`` carriers apart, and the CPE is summed after
   that slope is removed. Firmware sets ``CTL_CPDIST`` to 255 at every FFT
   size. At 50 ppm the phase difference it measures then stays near 0.1 rad at
   every size, and enough CP pairs fall that far apart even at 1K.
   The first P2 window of every acquisition frame is a probe (section
   4.2.1). In the first frame whose windows start the probe is also the
   first symbol of the CP check, and its impulse response places the frame
   once that check has passed on it.
6. P2 cells go to the L1 port. Firmware decodes L1, writes the frame
   configuration and commits it. The configuration takes effect at the
   following frame start, and data cells leave from then on. No symbol of a
   T2 acquisition has continual pilots, so the equalizer has no noise
   estimate before the first data symbol of the locked configuration, and
   every acquisition P2 cell leaves with the CSI-invalid flag. Firmware must
   weight such cells with a nominal CSI of its own when it decodes L1.

The FFT size comes from S2 bits 3 to 1 as listed below. Bit 0 of S2 is not
used by the block.

==========  ======  ======  ======  ======  ======  ======  ======  ======
S2[3:1]     0       1       2       3       4       5       6       7
FFT size    2K      8K      4K      1K      16K     32K     8K      32K
==========  ======  ======  ======  ======  ======  ======  ======  ======

During acquisition ``bol_gi`` windows symbols with the FFT size from S2 and the
guard it has confirmed, and issues the P2 symbols after every decoded P1 with
no flywheel. The post-FFT units take everything else from the configuration
bank. ``bol_ctl`` latches S1 and S2 when it leaves P1_SEARCH and reports them
in its status word. Firmware therefore answers ``EV_P1_FOUND`` by waiting for
the table window (section 8.2), reading the latched S2, loading the carrier
flag table for that size, writing the acquisition configuration for that size
(``K_total`` of the normal carrier mode, ``N_P2``, P2 pilot spacing,
amplitudes, seed) and committing it, which loads at once because the channel
is in acquisition. ``bol_ctl`` waits for ``csr_cfg_loaded`` before it enables
windows, and a load that lands while it is still in P1_OFFSET counts as well.

The acquisition configuration selects the Wiener bank that the host has
chosen for the network, the ``CFG_WBANK`` that the frame configuration will
carry, so P2 symbols are interpolated with bank ``CFG_WBANK + 1`` both
before and after lock. The choice matters for P2 because its pilots are three
carriers apart, and six in 32K SISO. In the project table set bank 4 lies at the
sampling limit of a spacing of six and interpolates it with a mean DC gain
of 0.96 over its phases, which leaves a uniform gain error of about 4 % on
every P2 cell. With bank 3 in the acquisition configuration and bank 1 in
the frame configuration, the P2 symbols taken after the fractional step and
before lock reached 25.7 to 25.8 dB in ``make test SUITE=full TEST=t2_mer_noiseless_4k``.
With bank 1 in both they reach 40.7 to 41.5 dB, and 41.5 dB or better after
lock.

Further P1s can be decoded before that load. Each sets ``EV_P1_FOUND``, but
the window does not reopen. A FEF P1 never changes the FFT size used by
``bol_gi``, and a T2 P1 with the latched S1 and S2 changes nothing. A decoded
T2 P1 whose S1 or S2 differs from the latched ones restarts the acquisition
with ``EV_LOSS``, in every state from P1_OFFSET to LOCK, so the size that
``bol_gi`` uses always matches the configuration that firmware loaded for the
first P1. In the
state that waits for L1 ``ctl_acq`` is low. After decoding L1 from the P2
cells, firmware writes the continual-pilot list of the free configuration bank
for the pilot pattern and carrier mode that L1 reports (section 8.3), then
writes the full frame configuration and commits it. It loads
at the next frame start, ``bol_ctl`` declares lock two cycles later, the
flywheel takes over and data cells leave from that frame on.

``bol_cell`` passes data cells only for symbols whose configuration bank has
a non-zero ``CFG_LDATA``, so symbols of the acquisition frame that are still in
the pipeline when lock is declared never leave as data.

A DVB-T channel skips P1. The guard-interval metric tests up to eight
(FFT size, guard) hypotheses and sets the FFT size and guard, the CP check
gives the integer offset, and TPS cells go to the L1 port with their tags.
``bol_gi_spphase`` finds the scattered-pilot phase from the boosted pilots
in about four symbols, so the channel estimate is right before TPS is
decoded. Firmware then names the frame position of one symbol by its tag in
``C_TALIGN``, and ``bol_gi`` starts the first locked frame at the next symbol
of position 0, whenever the write lands. A DVB-T channel keeps ``ctl_acq``
high while it waits for TPS, so its full configuration loads at once, and
``bol_ctl`` declares lock at that first locked frame start. The
guard-interval unit specification (sections 3.1, 4.4 and 4.5) gives the
rules.

A later ``C_TALIGN`` write that disagrees with the alignment ends the frame
in progress and starts a partial frame, which is not locked. ``bol_gi`` tells
``bol_cell`` its frame number when it starts (``gi_part_start``,
``gi_part_frm``), and ``bol_cell`` drops its data cells, counts the dropped
symbols and sets the discontinuity flag on the next symbol that leaves, so
the demapper port carries only locked frames. The frame that the write cuts
short has left its symbols up to the write, and the flag on the next symbol
marks the cut. A write that gives the next symbol position 0 starts a
complete frame with no partial frame between, and ``bol_gi`` then sets
``JT_DISC`` on that symbol, so every cut frame is followed by a flagged
symbol (interface specification, section 3.2.1). The partial frame is told
apart by its frame number rather than by a tag bit, because that number
already differs from its neighbours' and a bit would have to cross every
unit in the job tag.

The alignment is given by a tag rather than by the time of a commit, because
firmware cannot place an APB write on a symbol boundary. The phase detector
belongs to ``bol_gi``, which now also reads the transform's unload bus
(``fo_*``), because the symbol count that the phase corrects is kept there.

On a single-frequency network the window follows the rule of section 4.2
from the first impulse response on, and the figures for a 0 dB echo at the
guard are those listed below (bol_trk Tracking, section 3.8.1). ``N`` is the
FFT size, ``N_G`` the guard and ``e`` the distance of the echo past the
guard.

==========================  ==================================  =========================================
0 dB echo at delay ``d``    Window start                        Effect
==========================  ==================================  =========================================
``d <= N_G``                ``(N_G - d) / 2`` before the first  no intersymbol interference
                            path
``d = N_G + e``             ``e / 2`` after the first path      each path ``e / 2`` outside the guard,
                                                                interference about ``e / N`` of the
                                                                power (18.1 dB below it at 1K for
                                                                ``e = 16``)
==========================  ==================================  =========================================

In both cases the channel estimate holds the two paths only while ``d`` lies
within the span of the Wiener bank in use, and the P2 bank, which is the
next one, must fit the P2 pilot grid. At ``P2DX = 6`` this limits the data
bank to ``N / 8`` samples (bol_trk Tracking, section 3.8.1). Lock, once
reached, does not depend on the channel estimate.

Every T2 acquisition frame is placed from the impulse response of a probe of
its first P2 symbol (section 4.2.1), and the first locked frame inherits the
place of the last one. Before the probe's request, and where a probe gives
none, the windows place the middle grid of the guard-interval run at
``CTL_WADV``. The P1 timing is not used for it, because it lies between the
paths of a 0 dB pair only when both parts of the split correlation reach the
region threshold, near one path otherwise, and varies by about 20 samples
from frame to frame at 1K. The per-period peak of the guard-interval metric
wanders over the plateau between the two paths, and the middle of the
earliest and latest peak of the run lies near their midpoint. Run on the
bit-exact metric model at 1K with guard 64 and 25 dB SNR
(``python3 dv/unit/gi/grid_sweep.py``), it lay -1 to +2 samples from the
midpoint of a 0 dB pair 46 samples apart, whose margin in the guard is 9
samples, where the last peak of the run lay -15 to +23 samples from it. The
metric of an unequal pair is dominated by the stronger path, so the grid
places a -6 dB echo 40 samples after the first path 17 to 19 samples early,
as a single path, and a 0 dB pair close to the guard spreads the peaks over
most of the period (at 120 samples in a guard of 128 the grid lay -26 to +43
samples from the midpoint against a margin of 4). The probe corrects both
before any symbol of the frame leaves. The grid does not place the centre at
``CTL_WADV + N_G / 2``, because with the centre between the paths that would
put the first path outside the P2 bank.

A DVB-T channel has no probe. Its windows stay on the guard-interval peak
until the first request of ``bol_trk``, which comes from the first symbol
taken for an impulse response once the scattered-pilot phase is found, so
the TPS cells of the symbols before it are placed on that peak.

Loss of lock is declared on ``CTL_LOSS`` consecutive P1 misses, on a collapse
of the CP correlation or on a timeout. ``bol_ctl`` then restarts from step 1
without a reset, so a signal that returns at another offset is searched from
the nominal setting.

In T2 acquisition the windows run on into a FEF part until its P1 is
decoded, and to the next decoded T2 P1 when that P1 is missed. A collapse
there is a loss only once it has lasted four symbols with valid CP products
past a decoded T2 P1, or 2^23 samples in all, which is longer than any FEF
part of the standard. The hold-off is counted in symbols because at 16K and
32K the first symbol that can clear the collapse ends more than 40,000
samples after the decode. With a non-zero ``CFG_FEFINT`` lock also waits for the FEF
phase confirmed in a gate (section 4.2). That wait has its own bound of
``2 CFG_FEFINT + 3`` frame starts and restarts the lock timeout at each of
them, so it never depends on ``CTL_TOUT_LOCK``. The CP check of the window
step is bounded by eight failed sweeps (bol_ctl Acquisition and Lock
Control, sections 4 and 5).

After a return the first P1 can be decided while the ADC clips. ``bol_p1``
reports a P1 that meets the AGC burst mode as a failed decode, and
``bol_gi`` checks the P1 from which the acquisition windows were placed
against the symbol grid of the next decoded P1. A P1 off that grid by more
than the guard can also follow a right anchor when a P1 between them was
missed, a FEF P1 for example, whose FEF part the acquisition cannot place.
The later P1 then becomes the anchor of the acquisition frame with the
window offset back at zero, and the channel is not restarted. Only the
third such P1 since the restart restarts it, because the P1 timing then
does not repeat from frame to frame (guard-interval unit specification,
section 4.2, and bol_ctl Acquisition and Lock Control, section 4.3). A
wrong first P1 therefore never holds the channel without the lock timeout,
and a missed FEF P1 in acquisition costs no acquisition.

All frequency corrections go to the derotator, and the FFT bin mapping is fixed
for each size. All sampling corrections go to the Farrow accumulator.
``bol_trk`` freezes its loops through FEF parts.

8 Registers, Banks and Tables
=============================

8.1 Configuration banks
-----------------------

Each channel has a pending copy of the frame configuration (``CFG_R0`` to
``CFG_R11``) and two active banks. Firmware writes the pending copy and then
writes ``C_COMMIT``. At the channel's next frame start (``gi_frame_start``),
or at once while ``ctl_acq`` is high, a committed pending copy is loaded as one
set into the free bank, ``csr_cfg_cur`` switches to it and
``csr_cfg_loaded`` pulses. A write to a pending register while a commit is
outstanding is refused with ``pslverr`` and changes nothing. Every job carries
its bank index in ``JT_BANK``, and every post-FFT unit reads the bank named by
the symbol it processes. A bank is freed when ``bol_cell`` reports
(``cell_frame_done``) that the last frame using it has left. In acquisition,
where frames do not complete, the older bank is also freed once the channel is
drained, from a restart until ``ctl_cfg_wait`` rises and while it is high (the
register specification, section 4, gives the exact rule). Between a restart
and the acquisition load no symbol of the new generation exists, so a drained
channel has no symbol that names either bank. The drain is read from
``dat_room``, which after a restart is high only with every slot of the
channel estimator free, and from the estimator and equalizer output
handshakes. A rising edge of ``ctl_acq`` alone does not free a bank, because
symbols from before a stop may still be in flight. If no bank is free at a
frame start, the load waits for the next frame start.

Control registers (``C_CTRL`` to ``C_EQCFG``) steer acquisition and the loops,
not the processing of a frame's symbols, and take effect when written.

8.2 Table bus
-------------

``bol_csr`` reaches the table RAMs over a per-channel table bus. It raises
``tbl_req[c]`` with ``tbl_we``, ``tbl_id``, ``tbl_addr`` and ``tbl_wdata``
stable until the owning unit of that channel pulses ``tbl_ack`` for one cycle.
For a read, ``tbl_rdata`` is valid in the cycle of ``tbl_ack``. A unit drives
``tbl_ack`` and ``tbl_rdata`` low for table ids it does not own. A broadcast
write raises every channel's request and completes when all have acked. The
table ids and shapes are given in the interface specification.

``bol_eq`` also takes bits [31:16] of the ``TBL_WIENER`` words that carry the
noise factors of each bank (data, P2 and causal data), under the rule by
which ``bol_chest`` accepts the write, and does not acknowledge them. The
factors correct the noise variance for the estimator's noise at the
continual pilots, which depends on the bank and the time filter, so that CSI
is the cell's signal-to-noise ratio (the equalizer specification, section
3.6).

A table is written only while its channel is stopped (``CTL_RUN`` low), with
two exceptions. A Wiener bank that no configuration bank selects can be
written at any time. The tables that only post-FFT units read (carrier flags,
frame pilot signs and Wiener banks) can also be reached while the channel waits
for its acquisition configuration. ``bol_ctl`` raises ``ctl_cfg_wait`` in
P1_OFFSET and WAIT_CFG, which a T2 channel enters on a decoded P1
(``EV_P1_FOUND``) and a DVB-T channel on its guard result (``EV_GI_FOUND``).
``bol_csr`` opens the tables once no symbol of an older acquisition is left
in ``bol_chest``, ``bol_eq`` or ``bol_cell`` (the drain of section 8.1), and
keeps them open until a commit is written. It keeps them closed after the load
until ``ctl_cfg_wait`` falls, and for the whole wait when a commit was already
outstanding as it began. No post-FFT unit reads the tables meanwhile, because
``bol_ctl`` holds the windows until ``csr_cfg_loaded`` and the older symbols
have left. The register specification (section 5.2) gives the one definition
of the window that firmware and the tests use.

The window exists because the carrier flag table depends on the FFT size,
which is known only after P1, whereas a channel must run to find P1. Firmware
answers ``EV_P1_FOUND`` by waiting for the window, reading the latched S2,
loading the carrier flag table (and the pilot signs and Wiener banks where
they depend on the size) for that size, and then writing and committing the
acquisition configuration. A T2 acquisition needs no continual-pilot list,
because its P2 symbols have no continual pilots and its data-type windows
are given none (section 7). A DVB-T channel also writes the list of
the free bank for its FFT size, which the rule of section 8.3 allows in the
window. A table write accepted in the window always lands
before the load, because the window is closed while a commit is outstanding
and APB serves one transfer at a time, so no commit can be written while the
table write waits for its acknowledge. Every Wiener bank may be written in
the window, because the drained channel has nothing that reads one.

The drain is needed because older symbols can stay downstream well past the
P1 decision. An output port held across a loss of lock keeps a symbol in
``bol_cell``, and three waiting 32K symbols equalized at one carrier every
four cycles take about 334,000 cycles, against about 126,000 cycles from a
restart to the earliest P1 decision. A window write between the two classifier
reads of one carrier (``bol_chest`` and ``bol_cell``) would give that carrier
two classes.

The carrier flag table holds the reserved-tone and TPS flags, which depend
on the FFT size and carrier mode only. The continual pilots, which also
depend on the pilot pattern, are held apart in the lists of section 8.3.

Writes outside these cases are refused. Writes take the RAM port at once. An
access to a RAM that the datapath uses (a Wiener bank in use for reading)
waits for a free cycle, at most ``TBL_WAIT_MAX`` cycles, because the datapath
reads such a RAM at most one cycle in four. The MER accumulators are two
sets, one accumulating and one holding the last complete period, and table
reads reach only the complete one, so they do not wait for the datapath
(equalizer specification, section 3.8).

8.3 Continual-pilot lists
-------------------------

The continual-pilot set of a symbol comes from a list that belongs to its
configuration bank. Each channel has two lists, one for each active bank, in
table ``TBL_CPL``. A list holds the carriers of the continual pilots in
increasing order, one 16-bit entry each, and ends at its first entry with the
end bit set or at its last word. Every symbol that carries continual pilots
(a T2 data symbol, every DVB-T symbol) takes them from the list of the bank
named in its tag, so a new set takes effect with the configuration that
names it, at a frame start, in the units that read it (``bol_chest``,
``bol_trk`` and ``bol_cell``) alike.

Firmware writes the list of a bank only while that bank is free and no commit
is outstanding, and then commits the configuration, which loads into that
bank. No symbol in flight names a free bank, so the writes never meet a read
of the same list, and the commit cannot be written while a list write waits
for its acknowledge. A list write whose first access cycle finds the bank
current or busy, or a commit outstanding, is refused with ``pslverr`` and
changes nothing. In particular a write in the cycle of a bank load is refused,
because the load needs an outstanding commit. A load that meets a frame start
therefore always switches the configuration and its list in one cycle.
Firmware reads the current bank and the busy bits in ``C_ST_STATE``.

A pilot-pattern change on a running channel takes these steps:

1. Wait until the non-current bank is free (``C_ST_STATE`` bit 9 or 10 low),
   which it becomes once the last frame of the older configuration has left.
2. Write the list of that bank for the new pilot pattern and carrier mode.
3. Write the pending configuration and commit it. It loads at the next frame
   start.

The depth of a list is ``2^(MAX_FFT_LOG2 - 5)`` entries (1,024 at 32K), the
depth of the CP memory of ``bol_trk``. The standard's largest set at 32K has a
few hundred pilots and the project's table set 668 at most (PP3 and PP8 in
the 32K extended mode). The table below compares the storage of one copy with
a second carrier flag table selected by the bank.

=======================================  ===================  ===================
Storage of one copy                      Default (32K) bits   make pnr (8K) bits
=======================================  ===================  ===================
Two lists, 2 x 2^(MAX_FFT_LOG2 - 5)      32,768               8,192
x 16
Second flag table, 2^(MAX_FFT_LOG2 - 3)  131,072              32,768
x 32
One CP bitmap a bank, 2 x MAX_FFT x 1    65,536               16,384
=======================================  ===================  ===================

Each list has a written bit in every copy, cleared by reset and set by a
write of the list's entry 0. A list whose bit is clear reads as empty, so the
RAM contents left from before a reset, or never written, are not used.

Each of the three copies walks its list with a pointer in carrier order, so
no search is needed. Entry 0 of the symbol's list is read in the cycle in
which the first beat of the symbol enters the copy, one cycle before that beat
is compared, so it is ready for the first beat and a continual pilot at
carrier 0 is found. The last beat of the symbol before was compared with an
entry read a cycle earlier, so two symbols whose beats follow each other with
no idle cycle each start from their own entry 0. While the label of a
beat is below the entry, the carrier is no continual pilot. A beat whose label
equals the entry is one, and the pointer advances, and an entry below the
label (a list out of order) also advances it, so a bad list cannot stop the
walk. The next entry is read in the cycle of the advance and is ready for the
next beat, so a carrier a cycle can be classified with continual pilots on
adjacent carriers.

9 Memories
==========

The RAM sizes are listed below, per channel unless marked shared.

=======================================  ===================  ===================
RAM                                      Default (32K) bits   make pnr (8K) bits
=======================================  ===================  ===================
Sample ring, 2 x MAX_FFT x 24            1,572,864            393,216
FFT banks, 2 x MAX_FFT x 32, shared      2,097,152            524,288
FFT small banks, 2 x 4K x 32, shared     262,144              262,144
Data delay, 4 x K_max x 32               3,563,648            884,864
Pilot memory, 3 x ceil(K_max/3) x 32     890,976              221,280
MER accumulators, 2 x K_max x 32         1,781,824            442,432
P1 delay lines and bins                  about 150,000        about 150,000
Tables                                   about 350,000        about 275,000
CIR capture, 2^(MAX_FFT_LOG2 - 1) x 32,  524,288              131,072
shared
Constellation capture,                   524,288              131,072
2^(MAX_FFT_LOG2 - 2) x 64, shared
=======================================  ===================  ===================

``K_max`` is 27,841 at 32K and 6,913 at 8K. MISO uses the same sizes,
because a pilot column holds one observation of one class of channel in both
modes (section 6.5). The two capture RAMs sit in
``bol_csr`` and take eight ``fakeram7_2048x39`` macros each in the default
build and two each at 8K. The CIR capture holds the largest CIR job of a pilot
spacing of 3 or more (half of ``MAX_FFT`` taps). The constellation capture
holds 8,192 cells of a symbol at 32K, less than a whole symbol, so firmware
captures a long symbol in parts by stepping ``G_CON_K0`` over successive
captures. A whole symbol would need 1.8 Mbit for one capture.

10 Errors
=========

Each error is counted, raises a sticky status bit, and can raise the interrupt.

=========================================  ==============================================
Error                                      Action
=========================================  ==============================================
ADC FIFO overflow                          samples dropped, loss of signal reported
Ring overrun                               job dropped, waiting symbols released, time
                                           filter restarted, next symbol flagged
P1 not found before timeout                interrupt, search continues
P1 decode below threshold                  in acquisition, no detection; at lock, a P1
                                           miss and the frame continues
FFT job completes after its deadline       counted and flagged; cannot happen while
                                           every output port is ready
Loss of lock                               re-acquisition from step 1 of section 7
APB access to an unmapped address or a     ``pslverr``, no write
bad value
=========================================  ==============================================

11 Unit Interfaces
==================

11.1 Conventions
----------------

Every stream is valid/ready. A beat passes in a cycle where both are high, and
valid, once raised, holds with its payload until accepted. The resampler output
forks to ``bol_p1`` and ``bol_gi``. Each of them sees the beat as valid only
while the other is ready, so both take it in the same cycle. Pulse outputs
(``*_valid`` without a ready) are one cycle long. Multi-channel vectors place
channel ``c`` at ``[c*W +: W]``.

A port list cannot see the localparams that ``bol_defs.vh`` and
``bol_regs.vh`` define inside the module body. Ports that carry the job tag,
a configuration bank, both banks or the control vector therefore take their
widths from the macros of ``bol_ports.vh`` (``BOL_TAG_W``, ``BOL_CFG_W``,
``BOL_BANKS_W`` and ``BOL_CTL_W``), which is included ahead of the module.
The top level stops elaboration when one of them differs from ``JT_W``,
``CFG_W``, twice ``CFG_W`` or ``CTL_W``, so a change of the tag or of the
register count is made in the definitions and in one line of that header.

11.2 Job request and unload bus
-------------------------------

``p1_job_*``, ``dat_job_*`` and ``cir_job_*`` carry a job tag (``JT_*`` in
``bol_defs.vh``). The requester fills every field. ``JT_BUDGET`` is the
deadline budget in core cycles. ``JT_FRAC`` (P1 jobs) is the fractional offset
to remove, signed Q1.15 in P1 carrier spacings. The FFT loads part A through a
rotator multiplying sample ``n`` by ``exp(-j 2 pi JT_FRAC n / 1024)``.
``JT_WSTART`` is the first sample of the window. A CIR job loads
``2^JT_LOG2`` samples from ``cl_*`` of its channel.

The unload bus ``fo_*`` is broadcast to every channel's destinations.
``fo_first`` and ``fo_last`` mark the first and last bin of a job, and
``fo_tag`` holds the job tag through the unload, so a destination selects its
beats by ``JT_CH``, ``JT_KIND`` and ``JT_GEN``. Beats of two jobs never
interleave inside a 1,024-bin block.

``p1_room``, ``dat_room`` and ``cir_room`` say that the destination of the
channel's next job of that kind can take its whole output. A data job that
carries ``JT_DISC`` takes ``dat_empty`` as its room bit, and ``dat_break``
from ``bol_fft`` releases the symbols waiting in ``bol_chest`` while it waits
(section 6.2).

11.3 Ring read port
-------------------

``rr_req[c]`` with ``rr_sidx`` asks for samples ``rr_sidx`` to ``rr_sidx + 3``,
and ``rr_p1[c]`` marks a read of a P1 job. ``rr_gnt[c]`` accepts the request
in its cycle, and ``rr_valid[c]`` with ``rr_data`` follows exactly
``RING_RR_LAT`` = 6 cycles later, sample ``rr_sidx + j`` in
``rr_data[24*j +: 24]``. The four samples of a read are those of the ring,
rotated after a fractional carrier step when they are older than its index
and the read is not of a P1 job (section 11.5). ``ring_widx[c]`` is the
index of the next sample to be written.

11.4 P1 results
---------------

``p1_det_valid`` pulses once for each detection, which starts when the
metric reaches ``CTL_P1THR`` or on the area condition, and is reported after
the history scan. The area condition holds at a sample when the maxima of
the last 256 complete groups of four metric samples, not counting the group
of the sample, sum to at least ``72 CTL_P1THR`` and one of them is at least
``CTL_P1THR / 2 + CTL_P1THR / 4`` (each term truncated). The report comes
at most ``D + 6,178`` samples after the P1 start for a last path ``D``
samples after the first.
``p1_det_sidx`` is the absolute index of the first sample of P1 (start of
part C). ``p1_dec_valid`` pulses when the decode of that P1 is done, with
``p1_dec_ok`` (quality above ``CTL_P1Q``), S1, S2, ``p1_dec_fef`` (S1 says
FEF), the integer offset in P1 spacings and the fractional offset (signed
Q1.15 P1 spacings). The total offset in derotator units is
``(p1_dec_int + p1_dec_frac / 2^15) * CTL_P1SP``.

11.5 Tracking outputs
---------------------

``trk_frq`` and ``trk_tim`` are signed corrections in the LSB of the 48-bit
carrier and timing accumulators, added to the nominal values and to
``ctl_frq_off``. ``trk_cpe`` is the symbol's common phase error, 2 pi =
2^16, with the tag of that symbol. ``trk_win_off`` is the absolute window
offset requested, and ``trk_win_frame`` the ``JT_FRM`` of the job it was
measured from. ``trk_probe_done`` pulses once for every probe whose
impulse-response job ends (section 4.2.1), one cycle after the probe's
``trk_win_valid`` or without one, with the probe's ``JT_FRM`` on
``trk_win_frame``.

``bol_trk`` reads three outputs of ``bol_gi``. ``gi_corr`` carries, for
every sample and hypothesis, the sliding sum of the guard metric at the lag
whose magnitude is largest for that sample, with the hypothesis, its sample
index, the window energy at lag ``N`` and a full flag, while ``ctl_gi_en`` is
high. At 1K to 8K that lag is ``N``. The guard found (``gi_found_valid``
with its size and length) starts the fractional step at every size.
``gi_widx`` is the index of the next sample written to the ring. The fields
of ``gi_corr`` are the ``GIC_*`` names of the shared RTL definitions.

``bol_trk`` reports the fractional step made at the guard found to
``bol_gi`` on the ports listed below.

==================  ======  ================================================
Port                Width   Meaning
==================  ======  ================================================
``trk_rot_wait``    1       level from the cycle after ``gi_found_valid``
                            until the step is made; ``bol_gi`` grants no
                            transform read while it is high
``trk_rot_valid``   1       pulse, the step is made, once per restart,
                            dropped in a cycle of ``ctl_restart``
``trk_rot_sidx``    32      step index ``s_step``, ``ring_widx + 64`` at
                            the step, the first ring sample derotated with
                            the new word
``trk_rot_step``    16      step ``f`` applied, signed, one carrier = 2^16
``trk_rot_log2``    4       ``log2 N`` of the guard found
==================  ======  ================================================

``bol_gi`` multiplies every sample ``s`` of a transform read with
``0 < s_step - s < 2^(MAX_FFT_LOG2 + 2)`` (modulo 2^32) by
``exp(+j 2 pi f (s_step - s) / (2^16 N))``, except the reads of a P1 job,
until ``ring_widx`` passes ``s_step + 2 MAX_FFT + 64`` or ``ctl_restart``
comes. A step made after the CP result is not reported.

11.6 Channel estimate to equalizer
----------------------------------

One beat per carrier from ``k = 0`` to ``K_total - 1`` of a symbol, in order.
``ce_cell`` is the received cell with exponent ``ce_exp_cell``, ``ce_h`` the
channel estimate with exponent ``ce_exp_h`` (``ce_h2`` the second
transmitter's in MISO), ``ce_cls`` the carrier class, ``ce_ref`` the
transmitted pilot value (signed Q2.14, real) for pilots and zero for data.
Both exponents are constant over a symbol. ``ce_gap`` is constant over a
symbol and set when a column of its time filter had no observation (section
6.2).

11.7 Equalizer to cell mapper
-----------------------------

One beat per carrier, in order. ``eq_re`` and ``eq_im`` are the equalized
cell in constellation units, signed Q3.12. ``eq_csi`` is ``|H|^2 / sigma^2``,
the cell's estimated signal-to-noise ratio as a linear power ratio, IEEE 754
binary16 (equalizer specification, section 3.7). ``eq_csi_invalid`` marks a
CSI that is not the cell's estimate, and ``eq_split`` a MISO cell equalized
without its pair. ``bol_cell`` places both in the cell tag (bits 40 and 41,
interface specification, section 3.2).

11.8 Cell streams and output mux
--------------------------------

``co_*`` carry data cells of one channel in carrier order, ``co_l1`` routing
P2 and TPS cells to the L1 port. The mux arbitrates round-robin, cell by cell,
between channels with a beat ready, for each port independently.

11.9 Carrier classes
--------------------

``bol_cell_class`` decides the class of carrier ``k`` of a symbol as listed
below, the first matching row winning. Carriers outside ``0`` to
``K_total - 1`` are ``CLS_NULL``. The continual-pilot set comes from the list
of the symbol's configuration bank (section 8.3) and applies to every DVB-T
symbol and to the T2 data symbols of a bank with a non-zero ``CFG_LDATA``.
P2 and frame-closing symbols have no continual pilots, as in the standard,
and neither have the data-type windows of a T2 acquisition bank, which come
before the pilot pattern is known. The reserved-tone and TPS sets come
from the carrier flag table. Reserved tones count only when ``CFG_RT`` is
set.

==================  ==============================================================  ==========
Symbol type         Condition                                                       Class
==================  ==============================================================  ==========
P2                  ``k = 0``, ``k = K_total - 1`` or ``k mod CFG_P2DX = 0``        CLS_P2P
closing (FC)        ``k = 0``, ``k = K_total - 1`` or ``k mod Dx = 0``              CLS_P2P
data, DVB-T         ``k = 0``, ``k = K_total - 1`` or
                    ``k mod (Dx * Dy) = Dx * (l mod Dy)``                            CLS_SP
data, DVB-T         carrier in the list of the symbol's bank, ``CFG_LDATA``         CLS_CP
                    non-zero or DVB-T
DVB-T               TPS flag                                                        CLS_TPS
T2                  reserved-tone flag and ``CFG_RT``                               CLS_RT
any                 otherwise                                                       CLS_DATA
==================  ==============================================================  ==========

``l`` is the symbol index in the frame, the first P2 symbol being 0. ``Dy`` is
a power of two. A pilot is sent as ``+A`` or ``-A`` on the real axis. ``A`` is
``CFG_ASP`` for scattered pilots, ``CFG_ACP`` for continual pilots,
``CFG_AP2`` for P2 pilots and ``CFG_AFC`` for closing-symbol pilots (unsigned
Q2.14). The sign is ``-A`` when ``w_k xor p_l`` is 1, where ``w_k`` is the
reference bit of carrier ``k`` and ``p_l`` the frame pilot sign of symbol
``l`` (table ``TBL_PN``). The reference bits come from an 11-bit shift
register ``s`` loaded with ``CFG_SEED``. For each carrier from ``k = 0``,
``w_k = s[10]``, then ``s`` shifts left by one with ``s[0] = s[10] xor s[1]``.

In MISO the first transmitter sends every pilot as above. The second sends
the pilot of carrier ``k`` multiplied by ``(-1)^floor(k / S)``, with ``S``
the column spacing of the symbol (``CFG_P2DX`` for a P2 symbol, ``Dx`` for a
data or frame-closing symbol). The rule holds for scattered, continual, edge,
P2 and closing-symbol pilots alike. The carrier classes do not change. Note
that with ``CFG_P2DX`` different from ``Dx`` a continual pilot can fall in
different sign classes in the P2 and the data symbols of a frame, so its
received value changes between the last P2 symbol and the first data symbol,
and the symbol-to-symbol CP phase of ``bol_trk`` sees a step there. No test
runs MISO with ``CFG_P2DX`` different from ``Dx``.

``bol_trk`` does not use the classes. Its pilot sets for the CP check and the
products are listed below for each symbol type.

==================  ===================================  ===================================
Symbol type         CP integer check                     Products (CPE, slope, FLL)
==================  ===================================  ===================================
P2                  ``k mod CFG_P2DX = 0``               the same with ``k mod 32 <
                                                         CFG_P2DX``, about one in 32
                                                         carriers, to fit the CP memory
data, DVB-T         the continual-pilot list of the      the same
                    symbol's bank
data, T2, bank      none                                 none
with ``CFG_LDATA``
zero
closing (FC)        none                                 none
==================  ===================================  ===================================

Products are formed only with a previous symbol of the same kind of set (P2
pilots or list), so the first data symbol after the P2 symbols, the closing
symbol and the first P2 symbol after it give a CPE step that holds only their
window move (bol_trk Tracking, section 3.4) and leave the loops
unchanged. The equalizer's noise variance takes only ``CLS_CP``
carriers, so P2 and closing symbols leave it unchanged (equalizer
specification, section 3.5).

11.10 Image report
------------------

Each channel's ``bol_rsmp`` gives its carrier phase on ``rsmp_phase``, the
upper 16 bits of the 48-bit accumulator (2 pi = 2^16), to the channel's
``bol_chest``, which also reads ``CTL_NOMT`` of the channel's control vector
for the frequency gate. ``bol_chest`` sends one report per measured symbol to
the channel's ``bol_adc`` with the signals below (section 6.4).

====================  =====  =======================================================
Signal                Width  Meaning
====================  =====  =======================================================
``chest_img_valid``   1      pulse, one report
``chest_img_use``     1      the derotator frequency was inside the gate
``chest_img_log2``    4      ``log2 N`` of the measured symbol
``chest_img_re``,     16     ``E = E[s^2] / E[|s|^2]`` in the front-end frame, signed
``chest_img_im``             Q1.15
====================  =====  =======================================================

``bol_adc`` also takes ``ctl_out_en`` of its channel as ``ctl_lock``.
