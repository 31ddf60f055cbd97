=====================================
Bolero-DEMOD Top-Level Verification
=====================================

1 Testbench
===========

The top-level testbench ``bol_tb`` drives the whole ``bol_demod`` from its
ports. Behavioural models of the transmitter, the propagation channel, the
tuner and dual ADC, the firmware and the demapper surround it, and a
scoreboard checks every cell that leaves. A floating-point receiver written
in NumPy runs on the ADC samples the testbench dumps, and a comparison step
sets its results beside those of the block. The testbench is SystemVerilog
without the UVM library, and it builds in the default simulator and in
Verilator.

The parts and their files are listed below.

=====================  =============================  ==========================================
Part                   File                           Function
=====================  =============================  ==========================================
Models                 ``dv/tb/bol_tb_pkg.sv``        random numbers, transform, table set,
                                                      frame configuration, transmitter,
                                                      channel, resampler to the ADC rate
Scoreboard             ``dv/tb/bol_tb_sb.sv``         cell checks and MER per symbol type
Top                    ``dv/tb/bol_tb.sv``            clocks, resets, tuner and ADC, APB master,
                                                      stream sinks, invariants, watchdog
Firmware stand-in      ``dv/tb/bol_tb_fw.svh``        tables, control registers, acquisition
                                                      sequence, L1 decoding, resets in traffic
File list              ``dv/tb/bol_tb.f``             testbench sources
Stimulus tables        ``dv/model/bol_tb_prep.py``    table images and channel filter image
Reference receiver     ``dv/model/bol_rx.py``         float receiver on the dumped ADC samples
Test runner            ``dv/top/run_top.py``          simulation, model and comparison of a test
Test lists             ``dv/top/tests.txt``,          top-level tests of the CI suite and
                       ``dv/top/tests_full.txt``      of the full suite (section 5.8)
=====================  =============================  ==========================================

The core clock runs at 400 MHz. Each ADC clock runs at 48 MHz, built from
periods of 20,833 and 20,834 ps, with its own phase. Every model draws from
its own xorshift generator seeded from the test seed, so both simulators
produce the same stimulus.

2 Models
========

2.1 Transmitter
---------------

The transmitter builds T2 frames from the table set of ``dv/model/bol_tables.py``
(the project's own tables with the shapes of the standard's). A frame is a P1
followed by ``N_P2`` P2 symbols and ``L_data`` data symbols, the last of which
is a frame-closing symbol when ``CFG_FC`` is set. With ``CFG_FEFINT`` non-zero
a FEF part follows every ``CFG_FEFINT`` frames. It is a P1 with S1 = 2 and the
S2 of the size, then noise of the signal's power up to ``CFG_FEFLEN`` samples
from the P1 start. A test can blank the P1 of a chosen frame or FEF part
(noise of the same power in its place) or garble it (random carrier signs,
so it is detected and fails to decode).

The P1 is built from a 1K inverse transform of part A. The 384 active
carriers of the carrier bitmap carry S1, S2 and S1 again, each bit XORed with
the scrambling sequence and then differentially encoded from a reference of
+1. Part A is scaled by ``1/sqrt(384)``. Part C is the first 542 samples of A
and part B the last 482, both multiplied by ``exp(j 2 pi t / 1024)`` with
``t`` the sample index within the P1, as in the P1 thesis (section 5.3.1.3).

Carrier ``k`` of ``0`` to ``K_total - 1`` is placed in bin
``k - (K_total - 1)/2``. Carrier classes follow the architecture
specification (section 11.9): P2 pilots at ``k mod CFG_P2DX = 0``, closing
pilots at ``k mod Dx = 0``, scattered pilots at
``k mod (Dx Dy) = Dx (l mod Dy)`` and both edge carriers, then continual pilots
in every symbol type, then reserved tones when ``CFG_RT`` is set. A pilot is
``+A`` or ``-A`` on the real axis, negative when the reference bit of the
carrier XOR the frame pilot sign of the symbol is 1, with the amplitudes of the
table set. Data cells are random QPSK to 256QAM of unit average power, and a
symbol is scaled by ``1/sqrt(K_total)``. The guard is the last ``N_G`` samples
of the symbol.

Every transmitted data cell is kept per frame and symbol for the scoreboard
and written to ``tx_ch<c>.txt`` for the comparison.

The 4-bit ``CFG_NP2`` field cannot hold the sixteen P2 symbols that the
standard gives 1K, so 1K frames of the testbench carry eight. The other sizes
use the standard's counts (8, 4, 2, 1, 1).

A test with a second transmitter (section 2.3) gives it its own sample
stream. In a SISO frame the second transmitter sends the same samples as the
first, so the two form a single-frequency network. In a frame whose
configuration has ``CFG_MISO`` set, the P1 carries S1 = 1 (T2_MISO) and is the
same on both transmitters, and every P2, data and closing symbol is sent as
the architecture specification describes (sections 6.5 and 11.9). The data
cells pair up in carrier order, the first transmitter sends ``(x_A, x_B)``
and the second ``(-conj(x_B), conj(x_A))``, and the second sends nothing on
an unpaired last cell. The second transmitter sends the pilot of carrier
``k`` multiplied by ``(-1)^floor(k / S)``, with ``S`` equal to ``CFG_P2DX`` in
P2 symbols and ``Dx`` otherwise. The transmitted record keeps the cells of
the first transmitter, which are the cells that the block must deliver, and
the MISO flag of each symbol, which the scoreboard compares with the MISO tag
of every cell.

2.2 L1 signalling
-----------------

The L1 signalling is 160 bits. Bit ``b`` is bit ``b mod 32`` of word ``b / 32``
of the register images ``CFG_MODE``, ``CFG_GUARD``, ``CFG_PILOT``,
``CFG_FRAME`` and ``CFG_KTOT``. The L1 of a frame announces the configuration
of the next frame, so a commit made after reading it loads at the right frame
start.

The bits are sent with a repetition code of the testbench's own. The first 640
data cells of P2 symbol 0 carry four copies, copy ``r`` of bit ``b`` on cell
``160 r + (m_r b + a_r) mod 160`` with ``m`` = (1, 67, 113, 29) and ``a`` =
(0, 53, 107, 31). The copies of a bit therefore lie at spacings that differ
from bit to bit, so no echo delay puts all four copies of many bits in its
notches. In plain order (``m_r`` = 1, ``a_r`` = 0) the copies lay 192
carriers apart at 1K, and 0 dB echoes of 16 and 48 samples gave about 1 %
bit errors at 25 dB in a float simulation of the decoder made for this
change and not kept in the repository. With the present order and the
cells' CSI it gave no bit error over 60 draws at each of 13 delays from 8 to
126 samples. Each cell is
BPSK on the real axis, ``-1`` when the bit XOR a scrambling bit is 1. The
scrambling bits come from the reference-sequence register of section 11.9 of
the architecture specification loaded with 0x2A5. Without them the mostly
positive cells would add to a peak at the start of the symbol that clips in
the ADC. The other P2 data cells carry random QPSK.

The receiver removes the scrambling sign, clips the real part of each cell to
plus or minus 2, weights it by the cell's CSI and sums the copies, and over
several frames when asked to. A bit is 1 where the sum is negative. The CSI
weighting makes the sum a maximum-ratio combination, and the clip keeps a
cell in a deep notch from outvoting the others when its CSI is saturated
(the first symbol after a restart). All 1K to 32K sizes have at least 693 P2
data cells, so every size carries the four copies.

A cell flagged CSI-invalid, as is every L1 cell of a T2 acquisition, is
weighted by the stand-in's own estimate instead: the inverse of the mean of
``|y - sign(Re y)|^2`` over the cell and the two cells either side of it,
which is the noise of the equalized cell and grows as ``1 / |H|^2`` into a
notch. With equal weights, two notch copies of a bit outvoted two good ones
on the 0 dB echo at 120 samples of ``echo_inside_guard_1k``, one or two bits
in each acquisition frame, and the three-frame sum decoded ``CFG_FRAME`` with
one bit wrong, which the stand-in took because the testbench's L1 has no
CRC. The float receiver always has CSI and does not use this estimate.

2.3 Channel
-----------

The channel runs at the elementary rate of 64/7 MHz. It applies, in order:

* echoes with integer delays, negative for a pre-echo, and complex gains;
* Doppler on the echoes as a sum of eight sinusoids;
* loss of signal for a set time, after which the carrier offset and the
  timing change (the transmitter skips a set number of samples);
* carrier offset and Wiener phase noise;
* a CW tone;
* white Gaussian noise.

The SNR is set in the signal bandwidth, so the noise variance over the whole
elementary band is ``sum |g|^2 N / K_total / SNR`` for echo gains ``g``.

A second transmitter (``+tx2_delay``, ``+tx2_db``, ``+tx2_phase``) reaches the
receiver over a path of its own, a delay and complex gain without Doppler,
added to the first transmitter's paths before the carrier offset. Its gain
counts in the SNR like that of an echo.

A Kaiser-windowed sinc of 64 taps (beta 8), tabulated at 1,024 phases and
interpolated linearly between them, resamples the channel output to 48 MS/s.
The sampling offset is applied in its step. A test can move the offset to a
new value from a set time, in one step or along a linear ramp
(``+sro_change_at_ms``, ``+sro_change_ms``, ``+sro_to_ppm``), counted in
channel samples so that a step at the end of a loss of signal lands in the
silence. The interpolator alone leaves an error 52 dB below the signal at
the band edge.

2.4 Tuner and ADC
-----------------

The tuner follows the gain word ``tuner_gain`` (dB = word / 16) with a
first-order lag of 2 us. The ADC input is the channel sample times
``10^((gain - 40 + level) / 20)`` of full scale. The ADC adds a DC offset
(1 % of full scale on I, -0.5 % on Q), an IQ gain error (0.1 dB) and phase
error (0.5 degrees), rounds to ``ADC_W`` bits and clips. Every sample and the
gain word in force are written to ``adc_ch<c>.txt``.

2.5 Firmware stand-in
---------------------

The stand-in programs the block over APB with the names of ``bol_regs.vh``:

1. It reads ``G_ID`` and ``G_PARAM`` and broadcasts the P1 bitmap, S1/S2
   patterns, scrambling sequence, pilot signs, carrier flags of the size under
   test, Wiener banks for the pilot spacing and the channel filter.
2. It writes the control registers listed in section 2.6 and sets ``RUN``.
3. On ``EV_P1_FOUND`` it waits for the acquisition window (``C_ST_STATE[13]``),
   as the register specification (section 5.2) asks of firmware that loads
   tables for the size. It stops waiting early only when the control unit has
   already gone past WAIT_CFG on a commit that was outstanding before the P1.
   With ``+fw_skip_window`` it commits on the event itself. It then reads S1
   and S2 from the control unit's status word, writes the acquisition
   configuration for that size (``K_total`` of the normal carrier mode,
   ``N_P2``, P2 pilot spacing, amplitudes, seed, P2 data cells, the Wiener
   bank of the test's frame configuration, ``CFG_LDATA`` zero) and commits
   it.
4. It takes the first 640 cells of a P2 symbol 0 from the L1 port, decodes the
   L1 signalling of section 2.2 (optionally summed over several frames), checks
   it against what was sent, writes the continual-pilot list of the decoded
   pilot pattern into the free bank (waiting until that bank is free), writes
   the full configuration with the data cell counts it derives from the
   carrier flags and that list, and commits it. Because the
   testbench's L1 has no CRC, a decode is taken only when its fields are legal
   and its FFT size is the acquired one. Rejected decodes are counted.
5. It waits for ``EV_LOCK``, reads every unit status word and prints the
   estimates they hold (guard and size found, window offset, P1 fields,
   carrier word and timing step in use, residual drift and phase step), then
   reads L1 every frame and commits a changed configuration, with the list
   of its pilot pattern written into the free bank first. Each of these
   single-frame decodes is compared with the configurations sent, and the
   decodes with a wrong bit and their wrong bits are counted. On ``EV_LOSS``
   or ``EV_SIG_LOSS``, at this or any earlier step, it starts again at
   step 3.
6. At the end of the run it reads the event counters ``C_ST_EVCNT`` and the
   status words again.

``C_IRQST`` is polled every 2,000 core cycles, or every 256 in the loss
tests, so the moment a loss of lock is seen lies at most one poll after the
event. The frame length of a FEF part is given to the stand-in as a setting,
because the testbench's L1 carries only ``CFG_FEFINT``.

A latched S1 of 1 (T2_MISO) makes the acquisition configuration a MISO one,
with ``CFG_MISO`` set, P2 pilots three carriers apart, ``Dx`` 3 and
``CFG_WBANK`` 0, so that its P2 symbols take bank 1. The four taps of one
sign class lose DC gain in the wider banks (0.86 to 1.0 in bank 4), so the
SISO acquisition's bank 4 does not suit MISO. A MISO
configuration takes the MISO Wiener banks of the table set, whose taps of odd
``t`` interpolate the class of the carrier's own column and whose taps of
even ``t`` the other class (channel estimator specification, section 3.11).
Their noise factors are computed from the taps of the own class only. A test
that starts in SISO and switches to MISO writes the MISO coefficients into
the data and P2 banks that the MISO configuration selects, and its MISO
acquisition configuration selects the same pair (``+miso_acq_wbank``). A MISO
P2 symbol at 1K has 553 data cells, so it carries three copies of the L1 bits
(480 cells) in place of four, and the stand-in takes three copies from a cell
run whose MISO tag is set.

The carrier flag table depends on the FFT size, which is known only after P1,
while tables are written only with ``RUN`` low. The stand-in therefore loads
the flags of the size under test before it starts the channel. The T2
acquisition configuration has P2 symbols only and gets no continual-pilot
list, so acquisition runs on the P2 pilots alone. Its
``CTL_CPRNG`` (section 2.6) stays within the bound that the P2 pilot spacing
sets.

By default the stand-in waits for ``EV_L1_READY`` before it takes P2 cells.
The test ``t2_l1_early_1k`` takes them as soon as they arrive, which is the
order of the architecture specification (section 7).

2.6 Control register values
---------------------------

The stand-in writes the rate registers below and enables every interrupt
(``C_IRQEN``). Every other control value it writes is given in the register
map (section 3.5), as the settings with which the figures were measured.

===============  ===========================================================
Register         Value
===============  ===========================================================
``C_NOMF``       0
``C_NOMT``       24 MHz / (64/7 MHz) = 2.625 in Q4.44
``C_P1SP``       (64/7 MHz / 1024) / 24 MHz * 2^48
``C_CPS``        43.75 in Q8.8
===============  ===========================================================

A test can set the guard search instead: ``+gi_own`` writes the sent guard
as the only hypothesis, and ``+gi_hyps``, ``+gi_thr`` and ``+gi_filter`` give
the fields of ``C_GICFG``.

The DC and IQ shifts of 10 give loop time constants of 1.4 ms and 0.3 ms.
With the recommended DC shift of 15 the loop needs 44 ms, so the residual DC
of the testbench's ADC lands on the centre carrier throughout a 1K test.

2.7 Stream sinks
----------------

Both AXI4-Stream ports are sunk with ``TREADY`` high for a set percentage of
cycles, drawn per cycle, and optionally held low for ``stall_len`` cycles out
of every ``stall_every``.

3 Reference Receiver
====================

``bol_rx.py`` runs on the dumped ADC samples of channel 0. It removes the
testbench's DC, IQ and tuner gain exactly (its front end is a genie, and a
tuner that the testbench holds fixed is taken at that gain, whatever words
the block writes) and resamples to the elementary rate with a Kaiser-windowed sinc of 337 taps at
48 MS/s. It then follows the algorithms of the specification:

* the C-A-B correlators of the P1 thesis (section 5.3.1.4), with running
  averages of 1,024 samples, the detection and region rules of the P1 unit
  at the threshold (0.25) and split fraction (0.5) that the firmware
  stand-in writes to ``C_P1DET``, and the start of P1 from the centre of the
  region;
* the fractional offset from the argument of the combined correlator output,
  part A transformed after removing it, bin powers limited to four times their
  mean, the integer offset over -65 to 65 spacings and S1/S2 by
  correlation of the differential decisions with the patterns;
* the guard among the seven T2 guards by a floating-point form of the block's
  guard-interval metric and run rule (guard-interval unit specification,
  section 3.1), from the frame start after the first P1, and the residual
  fine offset from the argument of the correlation summed over the peaks of
  the winning run;
* the window of every frame placed with the midpoint of the first and last
  path half the guard after its start, from the impulse response measured on
  the pilots of that frame's first P2 symbol, the paths being the taps within
  12 dB of the strongest, read as delays within half its span of the advance
  (the frame timing restarts at every P1 that the gate below takes, and a
  P1 peak split by an echo moves it by up to 20 samples from one frame to
  the next);
* after L1 a gate on every P1 detection, as the flywheel applies at lock
  (guard-interval unit specification, section 4.3). A detection within the
  guard of the start that the frame before predicts restarts the frame
  timing. One further off but within 1,024 samples misses the gate, and its
  frame runs from the prediction. One further away starts the timing anew.
  Each missed gate is printed, and the detection is still checked against
  the sent P1;
* least-squares estimates at the pilots, turned by the window advance as the
  block does (section 6.1 of the architecture specification), interpolated in
  frequency with the Wiener bank of the configuration for data and closing
  symbols and the next bank for P2 symbols (the float coefficients of the
  table set), and in time linearly between the observations of each pilot
  column; the last P2 symbol gives the earlier observation for the first data
  symbols, and the frame-closing symbol, or else the latest observation, the
  later one for the last;
* zero-forcing equalization, with the cells saturated to the output range of
  the cell interface (signed Q3.12), and L1 decoding as the stand-in does.

In a frame whose P1 carries S1 = 1 the receiver follows the MISO rules of
the architecture specification (section 6.5) and the channel estimator
specification (section 3.11). Every pilot column is time-filtered as in SISO
and holds ``H1 + H2`` (even index) or ``H1 - H2`` (odd index). The frequency
interpolation forms the sum ``A`` of the taps of odd ``t`` and the sum ``B``
of the taps of even ``t`` with the float MISO coefficients of the table set,
with the class-keeping band-edge rule, and gives ``H1 = (A + B) / 2`` and
``H2 = (-1)^j (A - B) / 2``. The P2 and closing estimates enter the time
filter of data column ``c`` as ``H1 + (-1)^c H2``. Data cells are combined in
pairs (Alamouti), an unpaired last cell is equalized with ``H1``, and the
window is placed from the power sum of the responses of both classes (``H1 +
H2`` from the P2 columns of even index, ``H1 - H2`` from the odd ones). A frame whose S1 differs from that of the first frame is
received with the configuration that the L1 of the frame before announced.

With ``genie_offset`` and ``sampling_ppm`` the receiver removes the true
carrier and sampling offsets instead of its estimates (the genie receiver of
the 50 ppm tests). It also reports the mean per-cell SNR ``|H|^2 / sigma^2`` of
the channel for every symbol, and the MER of every data carrier. The channel
and the noise are measured against the power-weighted mean of ``Y / X`` over
the frame, each symbol scaled by its own complex gain, so that the noise of
the receiver's own estimate is not counted, as the interface specification
defines CSI (section 3.1). This holds on the static channels of the CSI tests.
The SNR of the receiver's equalized cells, which does hold the noise of its
estimate, is printed beside.

The receiver reports the P1 positions, fields and offsets, the FFT size, the
guard, the L1 fields, and the signal and error power of every symbol.

Without noise or echo the receiver reaches 46 dB on data cells and 43 dB on
P2 cells of the testbench signal at 1K, limited by the two interpolators and
by the Wiener banks of the table set (their DC gain error is -55 dB for bank 1
and -40 dB for bank 3 at a spacing of 6).

The testbench and the receiver expose matching accuracy taps, listed below.
With ``+tap=1`` the testbench writes the block's values of channel 0, and
the receiver saves its own at the same points. The t2_mer_noiseless tests
compare them (``dv/top/taps.py``) and print one ``tap`` figure per point as
a signal-to-error ratio. A test that asks for the taps fails when a tap is
missing or too short to compare.

============  ==========================  ==================================  =======================================
Tap           Block                       Receiver                            Error formed
============  ==========================  ==================================  =======================================
front end     ``adc_out_*``, 24 MS/s      input with the testbench's DC, IQ   against the best 24-tap filter of the
                                          and tuner gain removed exactly      receiver's input per 2,048 samples,
                                                                              after lock, split into DC, image and
                                                                              rest by a constant and a conjugate
                                                                              filter added to the fit
resampler     ``smp_*``, elementary rate  resampled stream                    as above, after a common carrier
                                                                              offset, which is printed
transform     ``ce_cell`` and its         spectrum of every window            against the mean channel of the frame
              exponent                                                        (``Y / X``, each symbol turned by its
                                                                              common phase and phase slope)
estimate      ``ce_h`` and its exponent   channel estimate                    against the same mean channel
cell          output cells                equalized cells                     against the transmitted cells
============  ==========================  ==================================  =======================================

4 Scoreboard Rules and Invariants
=================================

The scoreboard gathers the cells of one symbol per channel and port and checks
them when ``TLAST`` closes the symbol. The rules are listed below.

==============================================  =====================================================
Rule                                            Check
==============================================  =====================================================
symbol identity                                 the first symbol is matched to a sent one by tags and
                                                least error; the frame offset found then holds
content                                         every symbol has a median cell error at least 3 dB
                                                below the sent power (uncorrelated cells give about
                                                -1.5 dB); the median keeps the few cells at the
                                                notches of a 0 dB echo from deciding
every data cell leaves exactly once             the cell count equals the data cells sent, and no
                                                sent symbol is delivered twice
no pilot leaves                                 pilots among the cells change the count and the
                                                error of the symbol
carrier order                                   cell index ``i`` is tagged ``i``; ``TLAST`` is on the
                                                last cell only
time order                                      symbols follow one another within a frame and frames
                                                follow one another, with no gap
symbol cut by a restart                         a symbol that ends without ``TLAST`` is dropped
                                                unchecked only when the next symbol on its port
                                                carries the discontinuity flag, and the cuts are
                                                counted; otherwise it fails
tags                                            symbol type and symbol index match the sent symbol
no window probe leaves                          no cell tagged with symbol type 6 (a window probe)
                                                leaves either port; each such symbol fails, and
                                                the comparison fails on a non-zero count of probe
                                                cells or a missing count
MER per symbol type                             10 log10 of sent power over error power, summed over
                                                all checked symbols
configuration at a frame start only             ``csr_cfg_cur`` of a channel changes within four
                                                cycles of its ``gi_frame_start`` or while
                                                ``ctl_acq`` is high
AXI4-Stream rules                               a beat not taken keeps ``TVALID`` and its payload
quiet ports in core reset                       ``TVALID`` and ``pready`` low while the core domain
                                                is in reset, from the third core edge on (a reset
                                                net that starts low from a random initial state
                                                acts only at the first edge in simulation)
cycle watchdog                                  the test fails past a cycle limit set from the
                                                frame length and the frames the test needs
==============================================  =====================================================

The rules below cover discontinuities and loss of signal.

==============================================  =====================================================
Rule                                            Check
==============================================  =====================================================
frame tags through a discontinuity              a symbol flagged ``discont`` is matched to a sent
                                                symbol again and may follow a gap in the order;
                                                without a declared loss of lock its frame offset
                                                must be unchanged (a FEF or a dropped job)
frame tags after a loss of lock                 the frame counter keeps running but misses the
                                                frames without a frame start, so a new offset is
                                                taken at the first ``discont`` symbol, from either
                                                port
symbols under a signal loss                     symbols whose samples overlap the cut signal are
                                                checked for tags, order and count only
erased symbol                                   a symbol whose every cell carries the CSI-invalid
                                                mark with a CSI of zero (a column of its channel
                                                estimate had no observation) is checked for tags,
                                                order and count only, and the erased symbols are
                                                counted
nothing of a lost frame after the loss          no symbol of a frame on air when the stand-in saw
                                                the loss leaves after that moment
==============================================  =====================================================

The rules below cover ``C_TALIGN`` writes while a DVB-T channel is locked
(interface specification, section 3.2.1). The symbols before the write are
numbered by the old alignment and are not checked.

==============================================  =====================================================
Rule                                            Check
==============================================  =====================================================
cut frame                                       on both ports the symbols after a disagreeing write
                                                continue the numbering of the frame in progress,
                                                unflagged, until the first symbol that does not;
                                                both ports end it at the same symbol, and when the
                                                old numbering keeps the scattered-pilot phase
                                                (shift a multiple of 4) each of its symbols has the
                                                carrier order, ``TLAST`` and content of the sent
                                                symbol at its true position (an erased one its
                                                cell count only)
partial frame, cell port                        no symbol other than those of the cut frame leaves
                                                before the next complete frame; its first symbol is
                                                symbol 0, flagged ``discont`` on every cell, and
                                                raises ``EV_DISCONT`` (``C_ST_EVCNT``, read after the
                                                L1 port's first flagged symbol and again after it)
partial frame, L1 port                          the first symbol after the cut frame is flagged;
                                                when it is not symbol 0, it and the symbols after it
                                                carry frame field cut frame plus 1, run without a gap
                                                from the position after the cut frame's last symbol
                                                to position 67, follow the sent symbols at those
                                                positions, and are followed by symbol 0 of frame
                                                field plus 2, which is also that of the flagged
                                                cell-port symbol
write onto position 0                           when the first symbol after the cut frame is symbol
                                                0, it is flagged on every cell of both ports, and
                                                the cut frame ended at position 67
dropped-symbol count                            ``C_ST_UNIT`` at 0x13C bits [31:24] rises by the
                                                symbols of the partial frame (saturating at 255)
                                                from before the write to after the flagged symbol
write that agrees                               no symbol on either port carries ``discont`` after
                                                it, the time order holds, and over the next frame
                                                the dropped-symbol count and ``EV_DISCONT`` do not
                                                change
==============================================  =====================================================

The scoreboard reads ``TUSER`` at 48 bits, so that the marks reserved above
the 40 tag bits are seen once the port carries them. While the port is 40
bits wide they read as zero, that is, unmarked. The marks and the rules that
use them are listed below.

==============================================  =====================================================
Rule                                            Check
==============================================  =====================================================
full-scale CSI (bit 40, CSI invalid)            every cell at CSI ``0xFFFF`` (full scale of unsigned
                                                Q12.4) or ``0x7BFF`` (largest binary16 value) on
                                                either port is counted apart when bit 40 is clear,
                                                with the tag of the first such cell, whether or not
                                                its symbol matches a sent one
MISO cell equalized unpaired (bit 41)           written to the cell dump beside the CSI; a cell
                                                with it set is left out of the per-cell check of
                                                section 5.9
acquisition P2 before ``EV_L1_READY``           a P2 symbol whose first cell leaves on the L1 port
                                                while ``ctl_acq`` is high carries the P1 fraction
                                                error and is not usable for L1 (control unit
                                                specification, section 2); one that follows no sent
                                                symbol is counted, not failed, and the FEF tests
                                                fail on the count
==============================================  =====================================================

The two configuration signals are read from nets of the top level. After a
reset the scoreboard matches the first symbol again, because the frame
counter restarts.

5 Tests
=======

Each test is run as ``python3 dv/top/run_top.py --test NAME --fft SIZE --seed N``.
The runner writes the table images, simulates, runs the reference receiver and
compares. It prints ``TEST PASSED`` only when the testbench checks pass, no
error was logged, the receiver decodes P1, guard, FFT size and L1 as sent,
and every target of the test holds. Every test prints its figures on
``FIGURE`` lines. The tests are listed below.

=========================  ==================================================  ===================================
Test                       Stimulus                                            Targets beyond the invariants
=========================  ==================================================  ===================================
``t2_acq_1k``              1K, guard 1/8, 25 dB SNR, from reset to the L1      P1 fields, guard and L1 decoded as
                           decode of the first frame, P2 cells taken at once   sent, P2 cells checked
``t2_acq_1k_verilator``    the same in Verilator                               as ``t2_acq_1k``
``t2_awgn_1k``             1K, guard 1/8, PP dx 6 dy 2, 64QAM, 25 dB SNR,      lock and two whole frames of data;
                           from reset to locked data output                    no continual-pilot list written
                                                                               before L1 (acquisition on the P2
                                                                               pilots alone), then the PP2 list;
                                                                               every single-frame L1 after lock
                                                                               decoded as sent
``t2_l1_early_1k``         as above, P2 cells taken as soon as they leave      as above
``t2_mer_noiseless_1k``    no noise, no echo                                   data MER at least 40 dB
``t2_mer_echo_1k``         25 dB SNR, 0 dB echo at 32 samples (guard 128),     P2 and data MER within 0.2 dB of
                           L1 summed over three frames                         the reference receiver; every
                                                                               single-frame L1 after lock
                                                                               decoded as sent
``t2_awgn_32k``            as ``t2_awgn_1k`` at 32K, PP dx 3 dy 4, four data   as ``t2_awgn_1k``
                           symbols a frame
``t2_pp_change_1k``        Dy 2 to 4 and 64QAM to 256QAM from frame 5,         data of a frame after the change;
                           non-causal filter                                   no list before L1, the PP2 list and
                                                                               then the PP3 list written into the
                                                                               other bank while the channel runs
``t2_pp_change_8k``        as ``t2_pp_change_1k`` at 8K with the change from   as ``t2_pp_change_1k``
                           frame 8, since lock comes at the start of frame 5,
                           and ``L_data`` 4 to 16 (full suite)
``t2_fc_change_1k``        frame-closing symbol added from frame 5             data of a frame after the change
``t2_backpressure_1k``     both ports ready 60 % of cycles, held low 3,000     as ``t2_awgn_1k``
                           cycles in every 20,000
``t2_reset_core_1k``       core reset alone once data flows (at 15 ms at the   read value, re-acquisition, two
                           latest), ``G_ID`` read in the first cycle after     whole frames after it
                           it, full reload
``t2_reset_adc_1k``        ADC reset of channel 0 alone once data flows (at    re-acquisition, two whole frames
                           15 ms at the latest), status read in the first      after it
                           core cycle after it
``t2_random_init_1k``      random initial state of the block                   as ``t2_awgn_1k``
=========================  ==================================================  ===================================

The full suite repeats ``t2_mer_echo_1k`` at 32K (``t2_mer_echo_32k``) with
the same 32-sample echo. The 1K tests
simulate 13 M core cycles (32 ms) at most, at 35,000 to 80,000
cycles a second in the default simulator. Verilator gives the same figures
from the same seed. It took 409 s for ``t2_acq_1k`` including its build,
against 108 s in the default simulator.

The tests below check acquisition, SFN timing, synchronization, loss of lock
and FEF parts. Each prints, beside the float receiver's and the values sent,
the P1 fields and offsets, the FFT size and guard found, the carrier word and
timing step in use, the window offset, the event counters and the MER per
symbol type. The 16K and 32K variants are in the full suite, and section 5.8
gives the suite of each 1K variant. Sizes are given as 1K values, and at 32K the
echo delays scale with the guard. A 0 dB echo has a phase of 62 degrees.

==================================  ====================================================  ====================================
Test                                Stimulus                                              Targets beyond the invariants
==================================  ====================================================  ====================================
``sfn_pre_echo_1k``                 1K and 32K, 25 dB SNR, 0 dB pre-echo at half the      window centred on the paths (section
                                    guard but at most 300 samples (64 at 1K, 300 at       5.1), P2 and data MER within 0.2 dB
                                    32K), L1 summed over three frames                     of the receiver, lock kept
``echo_inside_guard_1k``            1K and 32K, 0 dB echo at the guard less 8 samples     as ``sfn_pre_echo_1k``, and every
                                    (120 at 1K)                                           single-frame L1 after lock decoded
                                                                                          as sent
``echo_past_guard_1k``              1K and 32K, 0 dB echo at the guard plus 16 samples    window centred on the paths, lock kept,
                                    (144 at 1K)                                           P2 and data MER within 0.2 dB of
                                                                                          the receiver
``p1_edge_hi_plus_1k``              carrier offset +64.45 P1 spacings                     P1 offset within 0.1 spacings, lock
                                                                                          and data
``p1_edge_hi_minus_1k``             +63.55 spacings                                       as above
``p1_edge_lo_plus_1k``              -63.55 spacings                                       as above
``p1_edge_lo_minus_1k``             -64.45 spacings                                       as above
``p1_sfn_top_2k``                   2K, guard 1/4, 0 dB echo at 300 samples               acquisition and lock kept, window
                                                                                          centred on the paths
``cw_dc_1k``                        CW at DC at signal power                              lock kept, MER printed
``cw_p1_band_1k``                   CW at 1.234567 MHz at signal power                    lock kept, MER printed
``cw_p1_band_m6_1k``                CW at 1.234567 MHz, 6 dB below the signal power       lock kept, MER printed
``sync_50ppm_plus_1k``              1K, 16K and 32K, +50 ppm sampling offset, +20         data MER within 0.5 dB of the genie
                                    carriers                                              receiver, first data cell within
                                                                                          three frames of the first P1
``sync_50ppm_minus_1k``             1K, 16K and 32K, -50 ppm, -20 carriers                as above
``doppler_1k``                      -3 dB echo at 16 samples with 20 Hz Doppler           lock kept, MER printed
``phase_noise_1k``                  Wiener phase noise of 30 Hz linewidth                 lock kept, MER printed
``loss_return_1k``                  1K and 32K, locked at +50 spacings, signal cut from   section 5.2; at 1K both timeouts
                                    5.5 frames for 5.2 frames, back at -40.3 spacings     read back as off after every
                                    and 5,000 samples later                               bring-up
``loss_return_hold_1k``             as above, both output ports held low from 5.45        section 5.2
                                    frames for one frame
``loss_return_reset_1k``            as above, core reset 20,000 cycles after the first    section 5.2
                                    P1 event of the re-acquisition
``loss_return_sro_1k``              as ``loss_return_1k`` at +50 ppm sampling offset,     section 5.2, timing step at the end
                                    the signal back at -50 ppm (full suite)               within 2.5 ppm of +50 ppm
``p1_undecodable_1k``               the P1 of frame 5 garbled (detected, not decoded)     lock kept, every data frame
                                                                                          delivered
``hold_drop_1k``                    Dy 4, non-causal, both ports held for 2.5 frames      lock kept
                                    from 4.6 frames, longer than the sample ring lasts
``fef_1k``                          a FEF part of 20,000 samples after every two frames   section 5.3
``fef_miss_1k``                     as above, the P1 of FEF part 5 and of frame 14 (the   section 5.3
                                    first after FEF part 6) blanked, well after lock
``fef_phase_unknown_1k``            ``CFG_FEFINT`` 3, the P1 of FEF parts 0 and 1         section 5.3, no ``EV_P1_MISS``
                                    blanked, so no FEF P1 is decoded before the full      required (both blanks fall before
                                    configuration loads (full suite)                      lock)
``fef_acq_1m7_1k``                  a FEF part of 14,000 samples after every frame, at    section 5.3, no ``EV_LOSS``
                                    the 1.845 MS/s elementary rate (full suite)
``csi_awgn_1k``                     25 dB SNR                                             mean CSI per symbol type within 0.5
                                                                                          dB of the receiver's mean per-cell
                                                                                          SNR
``csi_echo_1k``                     25 dB SNR, 0 dB echo at 32 samples                    as above
``mer_carrier_1k``                  25 dB SNR, CW at -30 dBc on carrier 601, ``TBL_MER``  the CW carrier 10 dB under the
                                    read over APB right after the last symbol of a        median; the period word names the
                                    period (``C_MERCFG`` 16) has left the port, and       last complete period of the
                                    again right after the next counted symbol has left    symbols that left; on the
                                                                                          carriers that are data in every
                                                                                          symbol of the period the median of
                                                                                          table MER minus the MER of its
                                                                                          cells within 0.1 dB; table MER
                                                                                          against the receiver's over the
                                                                                          same period (section 5.9); the
                                                                                          second read equal to the first in
                                                                                          every word
``mer_carrier_open_1k``             as ``mer_carrier_1k`` with ``C_MERCFG`` 8,            as ``mer_carrier_1k``, for the last
                                    ``TBL_MER`` read right after any counted symbol has   complete period before the read
                                    left the port, also inside a period
``blind_size_1k``                   1K and 32K, the stand-in loads no carrier flags and   lock kept
                                    no guard hypotheses before the run, and loads those
                                    of the size in S2 on ``EV_P1_FOUND`` (``+fw_blind``)
``t2_np2_16_1k``                    16 P2 symbols a frame, written through the header's   lock and data
                                    ``CFG_NP2`` field
``p1_early_search_1k``              30 dB SNR, -39.11 spacings; once locked, restarted    the first P1 decision after that
                                    with ``C_CTRL`` RESTART so that P1_SEARCH begins      entry is a failed decode, or carries
                                    450 samples on air ahead of a P1                      the S1, S2 and offset sent (within
                                                                                          0.1 spacings)
``p1_early_search_near_1k``         as above at +1.64 spacings (full suite)               as above
``p1_quiet_slot_1k``                40 dB SNR, ``C_LOSS`` 2, the P1 of frames 7, 9, 11    one ``EV_P1_MISS`` in each silent
                                    and 13 sent as silence, so the slot holds the         slot and none in another slot after
                                    channel's noise alone                                 lock, no good decode in a silent
                                                                                          slot, lock kept
``fef_s2_size_1k``                  1K, guard 1/16, two P2 and five data symbols with     section 5.3, lock kept, no
                                    the closing symbol, a FEF part of 8,940 samples       ``EV_P1_MISS`` (no P1 is withheld)
                                    after every two frames whose P1 carries S2 15,
                                    ``C_LOSS`` 3
``sync_50ppm_first_1k``             30 dB SNR, +50 ppm, +20.3 carriers, frames as in      data and closing-symbol MER within
                                    ``fef_s2_size_1k`` without FEF parts                  0.5 dB of the genie receiver, and
                                                                                          the data of each of the first two
                                                                                          delivered frames as well
``echo0db_first_lock_1k``           40 dB SNR, frames as in ``sync_50ppm_first_1k``       every data and closing symbol of
                                    with Dx 3, Dy 2 and Wiener bank 4, a static 0 dB      the first two delivered frames and
                                    pair from the start, the second path 30 samples       every P2 symbol on the L1 port up
                                    late at 0.46 rad                                      to them within 6 dB of the float
                                                                                          receiver in weighted MER, lock
                                                                                          kept
``echo0db_first_lock_b_1k``         as above, the second path 46 samples late at          as above
                                    -3.12 rad
``echo6db_first_lock_1k``           8K build, frames and bank as in                       as ``echo0db_first_lock_1k``
                                    ``echo0db_first_lock_1k`` with P2 pilots three
                                    carriers apart, a static second path at -6 dB
                                    (amplitude 0.5) 40 samples late at 2.54 rad
``echo6db_first_lock_35_1k``        as above, the second path 35, 38, 41 or 44 samples    as above
                                    late at 0.61, -2.27, 1.48 or -0.93 rad (also
                                    ``_38_``, ``_41_``, ``_44_``)
``echo_late_strong_first_lock_1k``  as above, the first path 6 dB below the second,       as above
                                    sent as a pre-echo 40 samples ahead at -1.2 rad
``echo6db_first_lock_320_8k``       as ``echo6db_first_lock_1k`` at 8K, guard 512, the    as above
                                    second path 320 samples late at 2.54 rad
``sync_50ppm_first_frames_1k``      80 dB SNR, +50 ppm, +20.354 carriers, frames as in    every data and closing symbol of
                                    ``sync_50ppm_first_1k`` with guard 1/16, ``C_TRK0``   the first two delivered frames
                                    FLL and SCO shifts 2, 6, 2, 6                         within 0.5 dB of the genie
                                                                                          receiver, lock kept
``gi_fef_carry_1k``                 40 dB SNR, frames as in ``sync_50ppm_first_1k``       guard found before the P1 that
                                    with guard 1/16, a FEF part of 7,812 samples after    follows the first pair of T2 frames
                                    every two frames, its P1 with S2 10; the sent guard   after the first P1, first data cell
                                    the only hypothesis, ``C_GICFG`` threshold 0x800 and  at most ``CFG_FEFINT`` + 2 frames
                                    filter 4                                              after that pair (section 5.3)
==================================  ====================================================  ====================================

The echo tests select the widest Wiener bank whose span the pilot grid can
resolve, as firmware would for a long echo. Bank ``b`` of the table set fits a
uniform profile ``(b + 1) N / 32`` samples wide centred on the window advance,
and pilot columns ``Dx`` carriers apart alias delays beyond ``N / (2 Dx)`` on
either side. P2 symbols take the next bank, so bank 3 is used at Dx 6 and bank
6 at Dx 3 (32K). The blind stand-in
writes the carrier flag table and the guard hypotheses in acquisition, between
``EV_P1_FOUND`` and the commit of the acquisition configuration, which the
table access rule of the register map does not allow yet.

The specification gives no level for Doppler or phase noise, so the levels
above are the testbench's choice and the tests check only that lock is kept.
The requirements give no CW level either. ``cw_p1_band_1k`` keeps the tone at
signal power, and ``cw_p1_band_m6_1k`` repeats it 6 dB lower beside it as a
measurement, not as a target. For an echo past the guard the MER is held to
the 0.2 dB of the echo inside the guard, with the receiver's window placed
as the block's.

The P1 probes answer every ``EV_P1_FOUND`` and ``EV_P1_BAD`` of channel 0
with a read of the P1 unit's status word and name the slot on air that the
decision belongs to, the latest P1 sent within 15,000 samples. A good
decode must carry the S1 and S2 sent in that slot. Because the P1 unit
sees the derotated stream, its offset is checked only for the first
decision after a restart, while the derotator is at zero.
``p1_early_search_1k`` places the entry with a second restart from
P1_SEARCH, which measures the settle time of RESTART and AGC (65,608
cycles), and takes the on-air sample at a core cycle as 64 plus the cycle
times the elementary rate over 400 MHz, so the entry lies a few samples of
front-end delay further ahead of the P1 at the block.
``sync_50ppm_first_1k`` runs at 30 dB, where the inter-carrier interference
of an uncorrected 50 ppm offset shows above the noise and the block's own
implementation noise does not. With no sampling offset, the same stimulus
and seed gave data MER within 0.1 dB of the genie receiver in both frames.

``sync_50ppm_first_frames_1k`` holds each data and closing symbol of the
first two delivered frames to the genie receiver, where
``sync_50ppm_first_1k`` holds the mean of each frame, in which the later
symbols of a frame make up for the first. At 80 dB the genie receiver
reaches about 55 dB, and the block's implementation noise alone leaves its
cells more than 0.5 dB below that (known issues).

The ``echo0db_first_lock`` tests hold each symbol to the float receiver, which
places every window, acquisition frames included, with the midpoint of the
paths at ``CTL_WADV``. On a 0 dB pair at 40 dB SNR the plain MER of a symbol
is set by the few cells beside the notches and moves by 10 dB from symbol to
symbol with the window in place. The check therefore weights the error and
the power of each cell by the power of the sent channel at its carrier,
which gives the MER at the channel output. There a path outside the guard
shows as interference across the band. Moved 24 samples, so that a path
lies 7 samples outside the guard, the float receiver loses 15 to 20 dB of
weighted MER, and with both paths at the edges of the guard 1 to 2.5 dB.
The margin of 6 dB lies between the two. A path one sample outside the
guard can stay within it. The plain MER of both receivers is printed beside
each symbol. The window start itself is not checked, because neither the
ports nor the status give the P1 timing that the window offset is taken
from.

The ``echo6db_first_lock`` tests run the same check on an unequal pair whose
span lies below ``N_G``. A window placed on the stronger path instead of the
midpoint leaves the other path past one end of the guard, so these tests
show whether the acquisition windows already follow the midpoint rule. They
send P2 pilots three carriers apart, the standard's SISO spacing below 32K,
and the same ``+p2dx`` sets the stand-in's acquisition configuration and the
spacing that the float receiver reads L1 and places its first windows with.

The testbench's Wiener image of a spacing holds the phases up to that
spacing only. With Dx 3 and P2 pilots six carriers apart, the stand-in
therefore loads the P2 bank, and the P2 noise factor of the data bank, from
the image of spacing 6, as the float receiver assumes.

5.1 Window check
----------------

The window offset is read from the guard unit's status word at the end of the
run. It is relative to the frame timing of the block's P1, which is not
visible at the ports. The check takes the block's P1 timing to be the float
receiver's, whose detector follows the same centre rule, and so compares the
offset with ``m - t``, where ``m`` is the midpoint of the sent paths from the
sent P1 and ``t`` the median timing error of the receiver's P1 detections
against the sent P1. The tolerance is the spread of those timing errors plus
one sample. The window must also start inside the ISI-free range, from the
last path less the guard to the first path, when the paths span no more
than the guard.

5.2 Loss checks
---------------

The loss tests check the points below.

* The stand-in sees ``EV_LOSS`` or ``EV_SIG_LOSS`` after the signal is cut and
  no later than four P1 slots (``C_LOSS`` is 4) after it, plus the gate of
  ``N_G + 10,240`` samples and one poll.
* The first ``EV_P1_FOUND`` after the loss comes after the signal has returned
  and reports the new offset within 0.1 spacings, so no P1 from before the
  re-acquisition is used.
* The first data cell after the return leaves within three frames of that P1
  (of the first P1 after the reset in ``loss_return_reset_1k``).
* No symbol of a frame that was on air when the loss was seen leaves after
  that moment.
* The scoreboard takes a new frame offset only at a symbol flagged
  ``discont`` (section 4).

In ``loss_return_sro_1k`` the sampling clock of the returned signal lies
100 ppm from the one locked to. The timing step in use removes the offset,
so it reads the offset negated, and at the end it must lie within 2.5 ppm
of +50 ppm, the residual that the sampling pull-in is expected to leave at
1K (tracking unit specification, section 3.9). The
pull-in measures the offset afresh after every acquisition, so at 1K a
timing integrator kept through the restart would also be pulled in, and the
test shows that re-acquisition follows a changed sampling clock rather than
that the integrators were returned to nominal. A kept integrator would show
only where the offset it adds pushes the guard decision past its limit (24.8
ppm at 32K), for example a return from +20 to -20 ppm at 32K, which is not
built.

5.3 FEF checks
--------------

The FEF tests check that ``EV_FEF`` is counted, that every data frame between
the first and the last delivered one leaves (so the first T2 frame after each
FEF part is processed), and that a FEF part falls between delivered frames. A
cell taken from a FEF part would fail the scoreboard's tag, order or content
rules. With a blanked FEF P1 the flywheel must cancel its windows, and with a
blanked T2 P1 it must release them.

``gi_fef_carry_1k`` bounds the guard search on frames too short for a run of
12 hits between two P1s. A FEF part ends a run, so with seven symbols a frame
and a FEF part after every two frames the run must cross the one T2 P1 of a
pair (guard-interval unit specification, section 3.1). The first pair that
starts after the acquisition configuration is loaded gives the search every
period of both frames, so the guard must be found before the next P1 after
that pair. The three-frame target leaves two frames from the guard to the
first data cell, and the FEF phase rule of the architecture (section 4.2)
up to ``CFG_FEFINT`` frames more, so the first data cell may come at most
``CFG_FEFINT`` + 2 frames after the pair. The testbench prints the sent
frame on air at the first ``EV_GI_FOUND`` and at the first P1 event. With
``--trace-gi``, ``run_top.py`` has the testbench log every evaluation of the
guard metric of channel 0, its decision and the P1 detections to
``sim.log`` (lines ``gim``).
5.4 Sizes, builds and channels
------------------------------

The top-level tests run in the simulator's compiled mode. The testbench is
built once for each build of the block and kept in ``build/simcache/``,
keyed on the build parameters, the simulator settings and the content of
every source and include file, and every test of that build reuses the
binary. ``TOP_SIM=default`` in the environment compiles at every run
instead. ``tools/README.rst`` names the simulator and gives the comparison of
its settings. The table images, which no test setting changes, are made once
for each content of their generators in ``build/simcache/tables_KEY`` and
copied by every test. ``dv/run_tests.py`` runs as many tests at once as the
processors it may use (its CPU affinity, so ``taskset`` sets it) and starts
them longest first. The order comes from the durations of earlier runs in
``build/tests/durations.json`` and, on a clean checkout, from the seconds of
the last recorded run in ``dv/results.txt`` (section 6), which serve only for
that order.

``t2_awgn`` and ``t2_mer_noiseless`` run at every FFT size, with the name
ending in the size (``t2_awgn_8k``). Each prints lock, the frames from the
first P1 event to the first data cell, and the MER per symbol type beside the
reference receiver's. The noiseless data MER target of 40 dB holds at every
size. Frames carry 16 data symbols at 1K, 8 at 2K and 4 from 4K up, so that
lock and whole frames come sooner. The 16K and 32K runs are in the full
suite (``make test SUITE=full``).

A build of the block is selected with ``--build``, written as in the
Makefile's ``BUILDS`` (``--build NCH=1,MAX_FFT_LOG2=13``). The runner passes
the parameters to the testbench as the macros ``TB_NCH``,
``TB_MAX_FFT_LOG2`` and ``TB_ADC_W``, which set the parameters of the block,
and gives ``ADC_W`` to the reference receiver. A test whose name ends in a
build (``t2_awgn_1k_nch4``) runs ``t2_awgn`` in that build.

Several channels run at once with ``+channels=N``. Channel c takes its own
frame configuration, seed, SNR and carrier offset from ``+chC_fft``,
``+chC_ldata``, ``+chC_seed``, ``+chC_snr`` and ``+chC_cfo``, and
``+elem_rate`` sets the elementary rate of every channel. Channel 0 keeps the
plain settings. The firmware stand-in broadcasts the tables of channel 0 and
then writes the carrier flags and Wiener banks of every channel of another
size or pilot spacing at its own select. The channel threads share the APB
master, one access at a time. At the end of a run the testbench reads the
``EV_OVERRUN`` and ``EV_DEADLINE`` counters of every channel and
``G_FFT_STAT``, and a test with ``sched_check`` fails on any count there or
on the event nets. Each channel has its own scoreboard on both output ports,
keyed by ``TID``, and its own reference receiver run. The channel tests are
listed below.

======================  ==================================================  ===================================
Test                    Stimulus                                            Targets beyond the invariants
======================  ==================================================  ===================================
``t2_chan2_1k``         default build, channel 0 as ``t2_awgn_1k``,         both channels locked with two
                        channel 1 at 1K with seed 11 and 0.3 carrier        whole frames, no overrun or late
                        spacings of offset, 25 dB SNR                       job
``t2_chan4_mixed_32k``  ``NCH=4``, 12 MS/s, channel 0 at 32K, channels 1    as ``t2_chan2_1k`` on all four
                        to 3 at 1K with their own seeds and offsets of 0.1  channels
                        to 0.3 carrier spacings, 30 dB SNR
``t2_chan4_32k``        ``NCH=4``, 12 MS/s, four channels at 32K            as ``t2_chan2_1k`` on all four
                                                                            channels
======================  ==================================================  ===================================

At 12 MS/s the channel filter image is designed for that rate, with its
passband edge 50 kHz beyond the widest signal.

5.5 MISO
--------

The MISO tests send PP1 (``Dx`` 3, ``Dy`` 4) with P2 pilots three carriers
apart and a closing symbol, so every symbol type is measured. The first
transmitter reaches the receiver over the direct path and the second over a
path of its own, given as a delay in guard intervals, a gain and a phase.
Each test prints the MER per symbol type beside the reference receiver's. The
tests are listed below. The 32K variants are in the full suite.

========================  ===================================================  ===================================
Test                      Stimulus                                             Targets beyond the invariants
========================  ===================================================  ===================================
``miso_noiseless_1k``     1K and 32K, no noise, second transmitter at delay    P2, data and closing MER at least
                          0, -3 dB, 120 degrees                                40 dB, lock kept
``miso_awgn_1k``          1K and 32K, 25 dB SNR, second transmitter at 3/16    P2, data and closing MER within
                          of the guard (24 samples at 1K), -2 dB, 62 degrees   0.2 dB of the reference receiver,
                                                                               lock kept
``miso_l1_1k``            as ``miso_awgn_1k``, from reset to the L1 decode,    L1 decoded as sent from the MISO P2
                          P2 cells taken as soon as they leave                 cells of the L1 port, P2 MER within
                                                                               0.2 dB of the reference receiver
``miso_switch_1k``        30 dB SNR, second transmitter as ``miso_awgn_1k``,   lock kept, every data frame between
                          SISO (PP2) up to frame 3, MISO (PP1) in frames 4     the first and the last delivered,
                          and 5, SISO again from frame 6                       data of MISO frames and of the SISO
                                                                               frames after them
========================  ===================================================  ===================================

Every cell of these tests passes the scoreboard rules of section 4, which
include its MISO tag. A change of S1 between T2_SISO and T2_MISO with the
same S2 keeps lock (control unit specification, section 4), so
``miso_switch_1k`` meets no loss of lock at its changes of S1.

5.6 Captures and interrupts
---------------------------

The capture tests arm the captures from the firmware stand-in once the
channel has locked and data cells flow, wait for the done bit of the
channel's ``C_IRQST``, and read the status, tag and every stored word over
APB. A read before the first capture and a read past the stored words must
be refused. The impulse-response test takes two one-shot captures and then a
continuous one, during which a read must be refused while ``BUSY`` is set,
and the status read before and after the words must show them whole (DONE
set, OVW clear). The constellation test takes three one-shot captures: the
next data symbol from carrier 0, a chosen frame and symbol from carrier 100
(``MFRM`` and ``MSYM`` set), and every carrier of P2 symbol 0 (``ALL``).

The checks are listed below.

=======================  =========================================================  ==============================
Test                     Check                                                      Tolerance
=======================  =========================================================  ==============================
``cir_capture_1k``       two paths, 0 dB and -6 dB at 20 samples, 25 dB SNR, the    spacing within 1 tap, echo
``cir_capture_32k``      job size is the least power of two at or above the         power within 0.5 dB of the
                         pilot columns and at least 512, the tag names a data       float receiver
                         symbol, the two strongest taps lie 20 Dx M / N taps
                         apart, and the echo power relative to the first path
                         matches the float receiver's response of the same
                         symbol
``cir_capture_miso_1k``  as ``miso_switch_1k`` at 25 dB, the first transmitter      as ``cir_capture_1k``, class
                         over the two paths of ``cir_capture_1k`` and the second    by class; odd class power
                         over its own path at delay 0, -3 dB, 120 degrees; three    relative to the even class
                         one-shot captures, each armed once a data symbol of its    within 0.5 dB of the float
                         mode leaves the port: SISO before the MISO frames, MISO,   receiver; the rest exact
                         and SISO after them; the status is polled from the arm
                         on; a MISO capture holds ``2 M2`` words, the even class
                         in words 0 to ``M2 - 1`` at the exponent of
                         ``G_CIR_TAG`` and the odd class after it at
                         ``G_CIR_EXP2``, and DONE, the interrupt and SEQ come
                         only with COUNT ``2 M2``; each class is checked as in
                         ``cir_capture_1k`` against the receiver's response of
                         its own columns; a SISO capture holds one job and
                         reads ``G_CIR_EXP2`` as zero
``con_capture_1k``       the carriers stored are the data carriers from K0 (every   exact
                         carrier with ``ALL``), and every data cell equals, in I,
                         Q and CSI, the cell of the same frame and symbol that
                         left on the output port; type, frame and symbol match
                         the selection
``irq_1k``               every source of the table below is seen in ``C_IRQST``     exact
``irq_hold_1k``          and cleared by writing it back, the interrupt line is
                         high two cycles after every enabled pulse on the event
                         nets of a channel and was high between every status
                         read with an enabled bit and its clear, and at the end
                         the line and ``G_IRQ`` are low with every enable clear
                         and follow ``C_IRQST`` with the enables set
=======================  =========================================================  ==============================

The float receiver's response is the inverse transform of its time-filtered
pilot columns of the captured symbol, zero-padded to the job size, as the
channel estimator pads its own. A path of delay ``tau`` lies at tap
``tau Dx M / N``. For a MISO symbol the columns of each class are taken
apart, and a path lies at tap ``tau 2 Dx M2 / N`` in both classes. The
second transmitter's path adds to the first path in the even class and
subtracts from it in the odd class, so the echo power differs by about
4.4 dB between the classes and a capture with the classes swapped fails.
The specification states no tolerance for the capture against a
floating-point response. The tolerances above were set from the
first run, in which the echo power was within 0.04 dB of the receiver's
and the spacing exact, and they leave room for the quantization of the
block exponent and the 25 dB noise.

The interrupt sources are provoked in turn as listed below. One source
cannot be provoked at the top level, and two are not provoked by these
tests.

===================  ===============================================================
Source               Provoked by
===================  ===============================================================
``EV_P1_FOUND``,     the normal acquisition (``irq_1k``)
``EV_GI_FOUND``,
``EV_LOCK``,
``EV_CFG_LOAD``,
``EV_CP_FOUND``,
``EV_L1_READY``
``EV_FEF``           FEF parts of 8,000 samples after every third frame
``EV_DEADLINE``      ``C_CPS`` of one core cycle a sample on a locked channel,
                     until the first late job, then the value of section 2.6
``EV_P1_BAD``        the garbled P1 of frame 7
``EV_P1_MISS``,      the same P1, once ``C_LOSS`` is set to 1 after ``EV_P1_BAD``;
``EV_LOSS``          the test then ends in the re-acquisition, so the size and
                     guard found at the end are not checked
``EV_TIMEOUT``       channel 1 started without a signal and a P1 timeout of one
                     unit
CIR and              the captures of section 5.6
constellation done
``EV_OVERRUN``,      both output ports held for 2.5 frames (``irq_hold_1k``)
``EV_DISCONT``
``EV_SIG_LOSS``      not provoked: no test of this group removes the signal of a
                     running channel (the loss tests do, without the line check)
``EV_FIFO_OVF``      cannot be provoked: the core side drains the ADC FIFO at
                     400 MHz against a 48 MHz ADC clock, and a core reset clears
                     the FIFO and the status together
table timeout        not provoked: an access waits ``TBL_WAIT_MAX`` request cycles
                     only while its table's owner leaves the bus no free cycle
                     that long, and no stimulus of the testbench keeps an owner
                     that busy
===================  ===============================================================

5.7 DVB-T
---------

A DVB-T channel is selected with ``+dvbt=1`` (``+chC_dvbt=1`` for channel
``c``). Its transmitter sends frames of 68 symbols of type 4 with no P1. The
scattered pilots sit at ``k mod 12 = 3 (l mod 4)`` and on both edge carriers,
followed by the continual pilots and then the TPS carriers of the table set's
DVB-T carrier flags, in the precedence of the architecture specification
(section 11.9). A TPS carrier that falls on a scattered pilot is a pilot in
that symbol. DVB-T pilots carry the reference bit ``w_k`` alone, with no frame
pilot sign, so the stand-in clears ``TBL_PN`` of a DVB-T channel.

Every TPS carrier of symbol ``l`` is BPSK on the real axis, ``-1`` when
``w_k`` XOR the TPS state of the symbol is 1. The state is 0 in symbol 0 and
is the state of symbol ``l - 1`` XOR TPS bit ``l`` from then on, so each bit is
sent differentially. The 68 TPS bits are laid out as listed below. The
synchronization word is drawn from a fixed seed in the table set
(``tps_sync.hex``) and is inverted in the odd frames of a superframe.

===========  =====================================================================
Bits         Content
===========  =====================================================================
0            differential reference
1 to 16      synchronization word, inverted when the frame number is odd
17 to 22     length indicator, 23
23 to 24     frame number in the superframe, the frame count modulo 4
25 to 26     constellation, as ``CFG_CONST`` (0 QPSK, 1 16QAM, 2 64QAM)
27 to 35     hierarchy and code rates, sent as zeros
36 to 37     guard, 0 to 3 for 1/32, 1/16, 1/8 and 1/4
38 to 39     mode, 0 for 2K and 1 for 8K
40 to 67     sent as zeros, the testbench has no BCH coder for the parity
===========  =====================================================================

The stand-in acquires a DVB-T channel as follows.

1. Before it sets ``RUN`` it writes the eight hypotheses 2K and 8K at guards
   1/4, 1/8, 1/16 and 1/32 into ``C_GIHYP``, eight hypotheses into
   ``C_GICFG``, zeros into ``TBL_PN``, and commits a DVB-T configuration with
   ``CFG_LDATA`` zero, which loads when the acquisition starts.
2. On ``EV_GI_FOUND`` it reads the size and guard found from the status word
   of ``bol_gi``, waits for the table window (``C_ST_STATE[13]``), loads the
   DVB-T carrier flags of that size, sets ``C_WIN`` to half the guard
   and commits the acquisition configuration (``Dx`` 3, ``Dy`` 4, no P2
   symbols, ``CFG_LDATA`` zero).
3. After ``EV_L1_READY`` it takes the TPS cells of every whole symbol from
   the L1 port. The state of a symbol is the mean of its TPS cells, each
   turned by ``w_k``, and its quality the magnitude of their sum over the sum
   of their magnitudes. A symbol flagged ``discont`` follows a correction of
   the pilot phase, so every state taken before it is dropped.
4. It decides every TPS bit from the sign of the product of two consecutive
   states, finds the synchronization word and its polarity, and reads the
   frame number, constellation, guard and mode. These must agree with what
   was sent.
5. It writes ``C_TALIGN`` with the symbol and frame fields of the newest TPS
   symbol and its position in the frame, then writes the full configuration
   (``CFG_LDATA`` 68, the constellation from TPS) and commits it. At lock it
   reads the aligned and refused bits of the ``bol_gi`` status word, and a
   refused write is an error.
6. It waits for ``EV_LOCK`` and then watches for ``EV_LOSS`` and
   ``EV_SIG_LOSS``, on which it starts again at step 2.

The L1 scoreboard compares the TPS cells of each DVB-T symbol with the sent
ones. It leaves out the symbols of the acquisition and every symbol up to
the first symbol 0 after lock, and it takes the frame offset that the data
cells of the cell port give, because TPS symbols repeat from frame to frame.
At every lock both scoreboards find the frame offset and the symbol order
again, since the L1 port's symbol flagged ``discont`` after a restart
belongs to the acquisition, which the L1 scoreboard leaves out. With
``+dump_acq=1`` the symbols it leaves out are still written to the L1 dump,
as ``Q`` blocks with their own frame and symbol tags, and with
``+trace_woff=1`` the testbench prints the tags, ``JT_DISC``,
``JT_NOPHASE``, ``JT_WSTART`` and ``JT_WOFF`` of every symbol of channel 0
at the channel-estimator output.

The float receiver's DVB-T path runs on the same ADC samples. It folds the
guard-interval correlation of each of the eight hypotheses over 24 symbol
periods and takes the hypothesis with the largest normalized peak, which also
gives the symbol start and the fractional carrier offset. That decision must
agree with the run rule of the guard-interval unit specification (section
3.1), which the receiver applies to the four guards of each size over the
same samples. The integer offset
is the shift within plus or minus 8 carriers that maximizes the coherent sum
of the continual pilots of consecutive symbols. The pilot phase is the one
with the most power on its scattered-pilot carriers. The window is placed
with the midpoint of the first and last path half the guard after its
start. TPS is decoded as by the
stand-in, and the frame start of the first synchronization word must agree
with the pilot phase. The channel is estimated from the scattered pilots,
linearly interpolated in time between the observations of each column, and
interpolated in frequency with the Wiener bank of spacing 3 that the
configuration names. Cells are equalized by zero forcing. Symbols are tied to
the sent frames by the position of their frame start. For a test that
checks symbols one by one the receiver also keeps the data and TPS cells of
every symbol and the MER of its TPS cells against the sent ones.

The DVB-T tests are listed below. The guard of ``dvbt_awgn`` comes from the
end of its name (``_g4`` for 1/4), and the others run at 1/32 unless the
table says otherwise. Each prints the size and guard found by the block and
by the receiver beside the values sent, the TPS fields, the time of lock and
the data MER beside the receiver's.

=========================  ===============================================  ==================================
Test                       Stimulus                                         Targets beyond the invariants
=========================  ===============================================  ==================================
``dvbt_awgn_2k_g4``        2K, guard 1/4, 64QAM, 25 dB SNR                  size and guard found, TPS decoded,
                                                                            lock, data MER within 0.2 dB of
                                                                            the receiver
``dvbt_awgn_2k_g32``       as above, guard 1/32                             as above
``dvbt_mer_noiseless_2k``  2K, guard 1/32, no noise                         data MER of at least 40 dB
``dvbt_echo_2k``           2K, guard 1/8, 25 dB SNR, 0 dB echo at half      as ``dvbt_awgn_2k_g4``
                           the guard, Wiener bank 5
``dvbt_loss_2k``           2K, guard 1/32, signal cut for half a frame      loss seen after the cut, guard
                           after four frames, back 5,000 samples later      found and lock after the return,
                           and 2 carriers off                               data delivered after it
``dvbt_echo6db_first_2k``  2K, guard 1/32, 40 dB SNR, static -6 dB echo     each TPS symbol up to the end of
                           40 samples after the first path, Wiener bank 2   the first locked frame and each
                                                                            data symbol of that frame within
                                                                            6 dB of the receiver
``t2_dvbt_chan2_1k``       default build, channel 0 as ``t2_awgn_1k``,      both locked, every symbol of
                           channel 1 DVB-T 2K at guard 1/32                 either channel tagged with its
                                                                            own type on both ports, no
                                                                            overrun or late job
``dvbt_*_8k``              the 2K tests at 8K, in the full suite            as at 2K
=========================  ===============================================  ==================================

The TPS parity bits are not sent, so a TPS decode is checked only against the
fields sent. The TPS carriers of the table set are drawn at random from the
carriers that hold no continual pilot, unlike those of the standard, and
some fall on scattered-pilot carriers, which take precedence. A 2K symbol
therefore carries 16 TPS cells, or 13 when its index is 3 modulo 4.

``dvbt_echo6db_first_2k`` holds the symbols that leave before the first
window request as the ``echo0db_first_lock`` tests do in T2 (section 5),
with the same weighting by the power of the sent channel and the same 6 dB
margin. Until ``bol_trk`` requests an offset the windows lie on the
guard-interval peak, which this unequal pair places near the stronger path,
so the echo can lie past the guard. Each symbol is tied to the sent one by
its window start in the trace, counted in symbol periods from symbol 0 of
the first locked frame, because the tags of the acquisition move with each
pilot-phase correction. The check takes the data symbols of the first
locked frame from the cell port and every TPS symbol up to the end of that
frame from the L1 port, acquisition included. A TPS symbol marked
``JT_NOPHASE`` is printed and not checked, because its pilots were taken at
the wrong carriers by design. The figures give the window offset of every
symbol and the range of the shortfall at each offset.

5.8 Suites
----------

The tests form two suites. The CI suite is what ``make test`` runs and what
``.ci/run`` calls: every unit and formal test of ``dv/unit/*/tests.txt`` and
the top-level tests of ``dv/top/tests.txt``. The full suite (``make test
SUITE=full``) adds ``dv/top/tests_full.txt``, which holds the 16K and 32K
runs, the four-channel runs, the DVB-T runs beyond ``dvbt_awgn_2k_g32``, a
few long unit-level runs, and the top-level tests that repeat a case of the
CI suite at another setting, seed or build. A test that leaves the CI suite
moves to the full suite and is never deleted.

The CI suite must let ``.ci/run`` finish within 60 minutes on two cores
(known issues, section 5). Its top-level tests are chosen so that every unit
and every feature runs at least once, apart from the four cases given after
the table, with T2 at 1K and 2K and DVB-T at 2K, and so that every
design-review row that named a top-level test of the CI suite still has one
there. The rows whose only top-level tests are long runs (R11, S5, S8, V1,
W3 and W7) were in the full suite before. The tests that stay are listed below with the case of the
full suite that each stands for.

=========================  ==========================================================
CI test                    Full-suite tests of the same feature
=========================  ==========================================================
``t2_awgn_1k``             ``t2_acq_1k`` (acquisition alone), ``t2_l1_early_1k`` (P2
                           cells taken as they leave, then lock),
                           ``t2_acq_1k_verilator``
``t2_pp_change_1k``        ``t2_fc_change_1k``
``t2_reset_core_1k``       ``t2_reset_adc_1k``
``hold_drop_1k``           ``t2_backpressure_1k``, ``irq_hold_1k``, ``irq_1k``
``t2_mer_echo_1k``         ``echo_inside_guard_1k``, ``echo_past_guard_1k``,
                           ``p1_sfn_top_2k``
``cw_p1_band_m6_1k``       ``cw_p1_band_1k``, ``cw_dc_1k``
``sync_50ppm_plus_1k``     ``sync_50ppm_minus_1k``, ``doppler_1k``, ``phase_noise_1k``,
                           ``cp_step_half_1k``, ``cp_half_carrier_1k``
``loss_return_hold_1k``    ``loss_return_1k``, ``loss_return_reset_1k``,
                           ``loss_return_sro_1k``
``fef_miss_1k``            ``fef_1k``, ``fef_miss_acq_1k``, ``fef_long_miss_1k``,
                           ``fef_long_miss_acq_1k``, ``fef_phase_unknown_miss_1k``,
                           ``p1_undecodable_1k``
``csi_awgn_1k``            ``csi_echo_1k``, ``csi_causal_1k``, ``csi_causal_dy4_1k``,
                           ``csi_high_snr_1k``, ``csi_restart_1k``
``mer_carrier_1k``         ``mer_carrier_open_1k``
``t2_awgn_2k``             ``t2_awgn_4k``, ``t2_awgn_8k``
``t2_mer_noiseless_1k``    ``t2_mer_noiseless_2k``, ``_4k``, ``_8k``
``t2_chan2_1k``            ``t2_awgn_1k_nch1``, ``_nch3``, ``_nch4``, ``_max8k``,
                           ``_max16k``, ``_adc10``, ``_adc14``, ``t2_dvbt_chan2``
``miso_switch_1k``         ``miso_noiseless_1k``, ``miso_awgn_1k``, ``miso_l1_1k``,
                           ``miso_cp_run_1k``, ``miso_backpressure_1k``
``dvbt_awgn_2k_g32``       ``dvbt_talign_move_2k``
``cir_capture_1k``         ``cir_capture_miso_1k``, ``cir_capture_32k``
``sync_50ppm_first_1k``    ``sync_50ppm_plus_1k`` (first locked frames at 50 ppm)
``hold_p2_epoch_1k``       ``hold_ring_skip_1k``, ``hold_ring_skip_short_1k``
``fef_miss_1k``            ``fef_s2_size_1k``
``sfn_pre_echo_1k``        ``p1_early_search_1k``, ``p1_early_search_near_1k``,
                           ``p1_quiet_slot_1k``
=========================  ==========================================================

Six cases run in the full suite alone. P1 at the edges of the search
range at the top level (``p1_edge_*_1k``) stands on the P1 unit tests
``p1_edge_pos`` and ``p1_edge_neg`` in the CI suite. The others are the ADC reset of one channel
(``t2_reset_adc_1k``), the interrupt line at the top level (``irq_1k`` and
``irq_hold_1k``, while ``hold_drop_1k`` provokes ``EV_OVERRUN`` and
``EV_DISCONT`` without the line check and ``csr_regs`` checks the line at
the register block), 16 P2 symbols a frame (``t2_np2_16_1k``), a T2 and a
DVB-T channel side by side (``t2_dvbt_chan2``), and the constellation
capture (``con_capture_1k``, while ``cir_capture_1k`` reads the
impulse-response capture over APB). The interrupt line and the
constellation capture left the CI suite after the final CI run of the
release measured the suite's processor time. ``echo_inside_guard_1k``,
``p1_edge_hi_plus_1k``, ``cir_capture_miso_1k`` and ``p1_undecodable_1k``
left it after the
two-core run of an earlier release (known issues, section 5).
``p1_early_search_1k``, ``p1_quiet_slot_1k``, ``fef_s2_size_1k``,
``hold_ring_skip_1k`` and ``hold_ring_skip_short_1k`` were written for the
CI suite and placed in the full suite before their first CI run, to hold the
two-core time. The unit tests of the same rules stay in the CI suite:
``p1_early`` and ``p1_dropout`` (P1 unit), ``gi_win_fef_s2`` and
``gi_win_hold`` (guard-interval unit).

A test that drives one channel runs on the ``NCH=1`` build, because channel
0 of the default build gives the same cells and figures (``t2_awgn_1k``
printed the same figures in both builds, seed 1). The default build keeps the two-channel tests and
the interrupt tests, which start channel 1. The full suite should be run in
the background whenever the RTL changes. A test that passed there and fails
later is a regression, as in the CI suite.

The unit-level tests of the full suite are ``p1_noise_long``,
``gi_metric_t2_frames_16k``, ``gi_metric_t2_frames_32k``, the same two at
plus and minus 60 ppm (``gi_metric_t2_frames_*_p60`` and ``*_m60``), the
cases of the decision on the P2 guard (``gi_metric_t2_p2_*``) with the
float sweep of its rule (``gi_p2_sweep``), ``trk_win_miso_1k``,
``chest_miso_switch_dy1``, ``chest_line_dx3_dy4``, ``chest_line_miso``,
``chest_line_restart``, ``chest_line_acq`` and ``gi_second_p1_in_gate``. Every other unit and
formal test belongs to the CI suite, apart from the 25 repeats of unit
tests in Verilator (names ending in ``_vl`` or ``_verilator``), which
moved to the full suite to hold the CI time on two cores. Each of their
cases runs in the CI suite in the default simulator, and ``make coverage``
builds every testbench in Verilator. The top-level tests are listed below
with their suite and build.

===================================  =====  ==========================
Test                                 Suite  Build
===================================  =====  ==========================
``t2_awgn_1k``                       CI     NCH=1
``t2_mer_noiseless_1k``              CI     NCH=1
``t2_mer_echo_1k``                   CI     NCH=1
``t2_pp_change_1k``                  CI     NCH=1
``t2_reset_core_1k``                 CI     NCH=1
``t2_random_init_1k``                CI     NCH=1
``sfn_pre_echo_1k``                  CI     NCH=1
``echo_inside_guard_1k``             full   NCH=1
``p1_edge_hi_plus_1k``               full   NCH=1
``cw_p1_band_m6_1k``                 CI     NCH=1
``sync_50ppm_plus_1k``               CI     NCH=1
``loss_return_hold_1k``              CI     NCH=1
``fef_miss_1k``                      CI     NCH=1
``p1_undecodable_1k``                full   NCH=1
``hold_drop_1k``                     CI     NCH=1
``csi_awgn_1k``                      CI     NCH=1
``blind_size_1k``                    CI     NCH=1
``mer_carrier_1k``                   CI     NCH=1
``t2_awgn_2k``                       CI     NCH=1
``t2_chan2_1k``                      CI     default
``miso_switch_1k``                   CI     NCH=1
``cir_capture_1k``                   CI     NCH=1
``cir_capture_miso_1k``              full   NCH=1
``dvbt_awgn_2k_g32``                 CI     NCH=1
``sfn_pre_echo_32k``                 full   NCH=1
``echo_inside_guard_32k``            full   NCH=1
``echo_past_guard_32k``              full   NCH=1
``sync_50ppm_plus_32k``              full   NCH=1
``sync_50ppm_minus_32k``             full   NCH=1
``sync_50ppm_plus_16k``              full   NCH=1
``sync_50ppm_minus_16k``             full   NCH=1
``loss_return_32k``                  full   NCH=1
``fef_phase_unknown_1k``             full   NCH=1
``fef_acq_1m7_1k``                   full   NCH=1
``blind_size_32k``                   full   NCH=1
``t2_awgn_32k``                      full   NCH=1
``t2_awgn_16k``                      full   NCH=1
``t2_mer_noiseless_16k``             full   NCH=1
``t2_mer_noiseless_32k``             full   NCH=1
``t2_mer_echo_32k``                  full   NCH=1
``t2_awgn_8k_max8k``                 full   NCH=1,MAX_FFT_LOG2=13
``t2_awgn_16k_max16k``               full   MAX_FFT_LOG2=14
``t2_awgn_32k_nch4``                 full   NCH=4
``t2_chan4_mixed_32k``               full   NCH=4
``t2_chan4_32k``                     full   NCH=4
``t2_awgn_8k_ldata8``                full   NCH=1
``t2_pp_change_8k``                  full   NCH=1
``miso_noiseless_32k``               full   NCH=1
``miso_awgn_32k``                    full   NCH=1
``miso_late_tx2_1k``                 full   NCH=1
``cir_capture_32k``                  full   NCH=1
``dvbt_awgn_8k_g4``                  full   NCH=1
``dvbt_awgn_8k_g32``                 full   NCH=1
``dvbt_mer_noiseless_8k``            full   NCH=1
``dvbt_echo_8k``                     full   NCH=1
``dvbt_awgn_2k_g4``                  full   NCH=1
``dvbt_mer_noiseless_2k``            full   NCH=1
``dvbt_echo_2k``                     full   NCH=1
``dvbt_loss_2k``                     full   NCH=1
``dvbt_echo6db_first_2k``            full   NCH=1
``dvbt_echo6db_first_2k_seed49``     full   NCH=1
``t2_l1_early_1k``                   full   NCH=1
``t2_fc_change_1k``                  full   NCH=1
``t2_backpressure_1k``               full   NCH=1
``t2_reset_adc_1k``                  full   NCH=1
``t2_acq_1k_verilator``              full   NCH=1, Verilator
``echo_past_guard_1k``               full   NCH=1
``p1_edge_hi_minus_1k``              full   NCH=1
``p1_edge_lo_plus_1k``               full   NCH=1
``p1_edge_lo_minus_1k``              full   NCH=1
``p1_sfn_top_2k``                    full   NCH=1
``cw_dc_1k``                         full   NCH=1
``cw_p1_band_1k``                    full   NCH=1
``sync_50ppm_minus_1k``              full   NCH=1
``doppler_1k``                       full   NCH=1
``phase_noise_1k``                   full   NCH=1
``loss_return_1k``                   full   NCH=1
``loss_return_reset_1k``             full   NCH=1
``loss_return_sro_1k``               full   NCH=1
``fef_1k``                           full   NCH=1
``csi_echo_1k``                      full   NCH=1
``t2_np2_16_1k``                     full   NCH=1
``p1_early_search_1k``               full   NCH=1
``p1_early_search_near_1k``          full   NCH=1
``p1_quiet_slot_1k``                 full   NCH=1
``fef_s2_size_1k``                   full   NCH=1
``sync_50ppm_first_1k``              CI     NCH=1
``echo0db_first_lock_1k``            CI     NCH=1
``echo0db_first_lock_b_1k``          CI     NCH=1
``sync_50ppm_first_frames_1k``       CI     NCH=1
``gi_fef_carry_1k``                   CI     NCH=1
``echo6db_first_lock_1k``            CI     NCH=1,MAX_FFT_LOG2=13
``echo6db_first_lock_35_1k``         full   NCH=1,MAX_FFT_LOG2=13
``echo6db_first_lock_38_1k``         full   NCH=1,MAX_FFT_LOG2=13
``echo6db_first_lock_41_1k``         full   NCH=1,MAX_FFT_LOG2=13
``echo6db_first_lock_44_1k``         full   NCH=1,MAX_FFT_LOG2=13
``echo_late_strong_first_lock_1k``   full   NCH=1,MAX_FFT_LOG2=13
``echo6db_first_lock_320_8k``        full   NCH=1,MAX_FFT_LOG2=13
``mer_carrier_open_1k``              full   NCH=1
``t2_awgn_4k``                       full   NCH=1
``t2_mer_noiseless_2k``              full   NCH=1
``t2_mer_noiseless_4k``              full   NCH=1
``t2_mer_noiseless_8k``              full   NCH=1
``t2_awgn_1k_nch1``                  full   NCH=1
``t2_awgn_1k_nch3``                  full   NCH=3
``t2_awgn_1k_nch4``                  full   NCH=4
``t2_awgn_1k_max16k``                full   MAX_FFT_LOG2=14
``t2_awgn_1k_adc10``                 full   ADC_W=10
``t2_awgn_1k_adc14``                 full   ADC_W=14
``miso_noiseless_1k``                full   NCH=1
``miso_awgn_1k``                     full   NCH=1
``irq_hold_1k``                      full   default
``t2_dvbt_chan2``                    full   default
``csi_restart_1k``                   full   NCH=1
``csi_restart_first_1k``             full   NCH=1
``fef_phase_unknown_miss_1k``        full   NCH=1
``dvbt_talign_move_2k``              full   NCH=1
``fef_long_miss_acq_1k``             full   NCH=1
``t2_awgn_8k``                       full   NCH=1
``cp_half_carrier_1k``               full   NCH=1
``csi_causal_dy4_1k``                full   NCH=1
``miso_backpressure_1k``             full   NCH=1
``t2_acq_1k``                        full   NCH=1
``t2_awgn_1k_max8k``                 full   NCH=1,MAX_FFT_LOG2=13
``miso_l1_1k``                       full   NCH=1
``csi_causal_1k``                    full   NCH=1
``fef_miss_acq_1k``                  full   NCH=1
``fef_blank_lock_1k``                CI     NCH=1
``fef_event_commit_1k``              CI     NCH=1
``fef_long_miss_1k``                 full   NCH=1
``con_capture_1k``                   full   NCH=1
``irq_1k``                           full   default
``csi_high_snr_1k``                  full   NCH=1
``cp_step_half_1k``                  full   NCH=1
``miso_cp_run_1k``                   full   NCH=1
``hold_ring_skip_short_1k``          full   NCH=1,MAX_FFT_LOG2=13
``hold_ring_skip_1k``                full   NCH=1,MAX_FFT_LOG2=13
``hold_p2_epoch_1k``                 CI     NCH=1,MAX_FFT_LOG2=13
``p1_level_step_1k``                 CI     NCH=1
``dvbt_partial_epoch_2k_g32``        full   NCH=1
``dvbt_early_cfg_2k_g32``            full   NCH=1
``dvbt_talign_agree_2k_g32``         full   NCH=1
``dvbt_talign_pos0_2k_g32``          full   NCH=1
===================================  =====  ==========================


5.9 Corruption and hang tests
-----------------------------

The tests below check that no cell leaves wrong without a mark and that no
acquisition waits for the lock timeout. Each runs on the one-channel build
(``--build NCH=1``), prints its figures beside the float receiver's, and
applies the scoreboard rules of section 4 with the marks given there.

===============================  ================================================  ====================================
Test                             Stimulus                                          Targets beyond the invariants
===============================  ================================================  ====================================
``csi_causal_1k``                25 dB SNR, causal time filter (``CFG_CAUSAL``)    mean CSI per symbol type within
                                                                                   0.5 dB of the receiver's mean
                                                                                   per-cell SNR
``csi_causal_dy4_1k``            as ``csi_causal_1k`` with ``Dy`` 4                as ``csi_causal_1k``
``csi_high_snr_1k``              45 dB SNR                                         as ``csi_causal_1k``, and no cell
                                                                                   at full-scale CSI without the
                                                                                   CSI-invalid mark
``csi_restart_1k``               as ``loss_return_hold_1k``, so the channel        no cell at full-scale CSI without
                                 restarts at bring-up and after the return         the CSI-invalid mark on either port
``csi_restart_first_1k``         as ``csi_restart_1k``                             as ``csi_restart_1k``, and on each
                                                                                   port the mean CSI of the first
                                                                                   symbol with an unmarked cell after
                                                                                   each restart within 0.5 dB of the
                                                                                   receiver's per-cell SNR
``cp_half_carrier_1k``           25 dB SNR, carrier offset +10.5 carriers, whose   lock with both timeouts off, no
                                 fraction is half a carrier                        ``EV_LOSS`` after the first lock, P1
                                                                                   offset within 0.1 spacings
``cp_step_half_1k``              25 dB SNR, +10 carriers, stepping by +0.5         lock with both timeouts off, no
                                 carriers at 1.08 frames, after the P1 that the    ``EV_LOSS`` after the first lock,
                                 first acquisition measures and before the P2      carrier word within 0.1 carriers of
                                 symbols of its CP check, so the residual there    +10.5 at the end; the receiver is
                                 is half a carrier                                 given the step
``fef_phase_unknown_miss_1k``    ``CFG_FEFINT`` 4, FEF parts of 20,000 samples,    section 5.3, no ``EV_LOSS`` after
                                 the P1 of FEF part 0 blanked, so the first FEF    the first lock, no symbol on either
                                 P1 after the configuration load (at the start     port that follows no sent symbol
                                 of frame 3) is missed with no FEF P1 decoded
                                 before it
``fef_miss_acq_1k``              a FEF part of 20,000 samples after every frame,   as ``fef_phase_unknown_miss_1k``
                                 the P1 of FEF parts 0 and 1 blanked during
                                 acquisition
``fef_blank_lock_1k``            FEF parts of 20,000 samples after every two       no ``EV_LOSS``, ``EV_TIMEOUT`` or
                                 frames, the P1 of FEF part 3 blanked at lock      ``EV_SIG_LOSS``, one ``EV_P1_MISS``
                                                                                   at least, the first data cell
                                                                                   within ``CFG_FEFINT + 3`` frames of
                                                                                   the first P1, no symbol on either
                                                                                   port that follows no sent symbol
``fef_event_commit_1k``          a FEF part of 20,000 samples after every frame,   lock with both timeouts off, no
                                 the P1 of frame 0 blanked, so the search decodes  ``EV_LOSS`` or ``EV_TIMEOUT`` at
                                 the P1 of FEF part 0 first; the stand-in commits  all, no symbol on either port that
                                 on ``EV_P1_FOUND`` without waiting for the table  follows no sent symbol
                                 window (``+fw_skip_window``)
``fef_long_miss_1k``             FEF parts of 40,000 samples after every two       section 5.3, lock kept (no
                                 frames, the P1 of FEF part 3 blanked at lock      ``EV_LOSS`` at all), no symbol on
                                                                                   either port that follows no sent
                                                                                   symbol
``fef_long_miss_acq_1k``         as ``fef_long_miss_1k`` with the P1 of FEF part   as ``fef_long_miss_1k``
                                 0 blanked instead, during the wait for L1
``dvbt_talign_move_2k``          DVB-T 2K, guard 1/32, 25 dB SNR; the first        the realignment rules of section 4,
                                 ``C_TALIGN`` names its symbol five positions      every cell from the next frame start
                                 late, and once a symbol numbered 30 to 39 of      on exactly once and in order, lock
                                 the wrongly aligned frame has left, the stand-in  and TPS as the other DVB-T tests
                                 names it at its true position
``miso_backpressure_1k``         ``miso_switch_1k`` with both ports ready 60 % of  as ``miso_switch_1k``, and every
                                 cycles and held low for 6,000 cycles in every     data cell of the MISO frames within
                                 16,000                                            the per-cell limit of the
                                                                                   receiver's Alamouti combine
``miso_cp_run_1k``               ``miso_switch_1k`` with continual pilots added    as ``miso_backpressure_1k``, cells
                                 on carriers 400 to 407 of every table set, so     marked as split left out
                                 the pair around them has nine or more carriers
                                 between its cells in about half the symbols
===============================  ================================================  ====================================

The CSI tests compare the mean CSI with the receiver's per-cell channel SNR.
The interface specification (section 3.1) and the equalizer specification
(section 3.7) define CSI as the channel's per-cell SNR ``|H_k|^2 / sigma^2``,
with the noise of the channel estimate removed by the bank factors, so the
reference is the channel's SNR and not that of the delivered cells. Beside
it each CSI test prints the SNR of the block's delivered cells, from their
error against the sent cells over the same symbols, which is not checked.
The two references differ by the noise of the estimate. At 25 dB
(``make test TEST=csi_awgn_1k FFT=1K SEED=31``) the mean CSI lies -0.36 dB
(P2) and -0.15 dB (data) from the channel's SNR and +1.73 dB and +0.85 dB
from the delivered cells, with the cells of estimates of fewer than
``2^CTL_NVSH`` pilots marked and left out. Without that mark the base of
the release gave -0.36 and -0.22 dB, and an earlier commit +0.30 and
+0.05 dB. At
45 dB (``csi_high_snr_1k``) the block's own implementation noise enters the
continual-pilot residuals, and the mean CSI lies -2.94 dB and -2.98 dB from
the channel's SNR and +0.33 dB and +0.12 dB from the delivered cells, so
that test fails against the specification. No one reference fits both.

The per-cell MISO check compares each data cell of a MISO frame with the
receiver's cell of the same symbol. A cell of an Alamouti pair equalized alone lies about
``|H2 / H1|^2`` times the power of the other cell of the pair from the
combine, while the two receivers' estimates differ only by their own
noise. A cell fails when its distance exceeds both 20 times the median
distance of its symbol and 0.05 of the unit power. With exponentially
distributed distances, noise alone passes 20 median distances (about 14
means) with a probability near ``e^-14`` a cell. SISO frames are left out.
In the first SISO frame after MISO the two receivers' band-edge cells differ
by up to 0.14 of the unit power (``miso_backpressure_1k``, frame 6, symbols 8
and 9, cells 749 to 756), with the receiver as often the further from the
sent cell as the block.

The equalizer splits a pair when seven or more carrier beats lie between its
cells (equalizer specification, section 3.2), and a held output port delays
whole symbols but adds no beat between two cells of one symbol. The carrier
gap of ``miso_cp_run_1k`` therefore reaches the split, while
``miso_backpressure_1k`` checks that backpressure alone splits none.

The check of ``TBL_MER`` against the receiver uses the last complete period
read by ``mer_carrier_1k``, the ``C_MERCFG`` symbols (M, 16 here) that had
left the port when the table was read. The receiver's decision-directed
errors of the same symbols give its per-carrier MER, on the carriers that are
data in every symbol of the period. Each carrier's figure is the error energy
of M cells. With complex Gaussian noise that energy is a sum of M
exponential terms, whose relative spread is ``1 / sqrt(M)``, so one MER
estimate spreads by about ``10 / ln(10) / sqrt(M)`` dB, 1.09 dB at M of 16.
The difference of the block's and the receiver's figure is bounded as if the
two were independent, although both see the same noise, which makes the
limits loose rather than tight. A carrier fails beyond four times the spread
of that difference (6.1 dB at M of 16). The median over K carriers spreads by
about ``1.25 sqrt(2 / K)`` times the spread of one estimate, and it fails
beyond the requirements' 0.2 dB plus three times that spread (0.42 dB at K
near 700). A table read across two periods, or over part of one, moves every
carrier by ``10 log10`` of the ratio of the symbols counted to the symbols
assumed, 3 dB for half a period, which the median check catches.

The first read of ``mer_carrier_1k`` ends a period at the last counted symbol
of a frame, so no counted symbol reaches the equalizer while it runs, and a
table without a complete-period set would return the same words. The second
read follows the first counted symbol of the next frame, which opens the next
period. It must return the words of the first read exactly, with the same
period word. A table that showed the open period would hold one symbol on
every carrier the open period has reached, 12 dB above the complete period
at M of 16.

5.10 Port holds, level steps and early DVB-T commits
----------------------------------------------------

The tests below drive cases in which symbols can be lost, estimates made
from missing observations, or cells delivered from unaligned frames. Each runs
on the one-channel build, with the 16,384-sample ring of the 8K build
(``--build NCH=1,MAX_FFT_LOG2=13``) where the table says so, and its checks
read the port dumps.

A port hold (``+vt_hold_port``) starts at a chosen cell of channel 0, named by
its sent frame, symbol and cell index (the middle cell by default), and lasts
a number of symbol times of ``N + N_G`` samples. After it, both ports can be
made ready a given share of cycles. With ``+vt_tuner_db`` the tuner ignores
``tuner_gain`` and keeps the given gain, and ``+vt_level_*`` steps the signal
level at the first sample of the P1 of chosen frames. With ``+vt_dvbt_early``
the DVB-T stand-in commits the full configuration of the sent signal, its
``CFG_LDATA`` included, before ``RUN`` and again in the acquisition table
window, an order that the control unit specification (section 2) leaves
free. The correcting ``C_TALIGN`` write of the realignment test (section 5.9)
is made a set number of cycles (``+vt_realign_delay``) after a cell of an
old-numbered symbol between ``+vt_realign_lo`` and ``+vt_realign_hi`` has
left the cell port. The checks are listed below the table.

===============================  ================================================  ====================================
Test                             Stimulus                                          Targets beyond the invariants
===============================  ================================================  ====================================
``hold_ring_skip_1k``            8K build, guard 1/16, 40 dB SNR, cell port held   lost symbols counted as drops
                                 17 symbol times from the middle of data symbol
                                 12 of frame 6, then both ports ready half the
                                 time
``hold_ring_skip_short_1k``      as ``hold_ring_skip_1k``, held 15 symbol times    as ``hold_ring_skip_1k``
                                 (16,320 samples, less than the ring)
``hold_p2_epoch_1k``             8K build, guard 1/16, 40 dB SNR, ``N_P2`` 2,      every unmarked data cell right
                                 ``L_data`` 5 with a closing symbol, ``Dy`` 2,
                                 L1 port held 10 symbol times from the middle
                                 of P2 symbol 0 of frame 8
``p1_level_step_1k``             guard 1/16, 80 dB SNR, ``N_P2`` 2, ``L_data`` 5,  every P2, data and closing symbol
                                 tuner gain fixed at 28 dB, level 6 dB down from   at 40 dB MER or more
                                 the P1 of frame 8, up from frame 10 and down
                                 again from frame 12
``dvbt_partial_epoch_2k_g32``    DVB-T 2K, guard 1/32, 45 dB SNR, alignment        every unmarked data cell right,
                                 written 4 positions late, then corrected so       the realignment rules of section 4
                                 that the cut frame leaves a partial frame at
                                 positions 65 to 67
``dvbt_early_cfg_2k_g32``        DVB-T 2K, guard 1/32, 25 dB SNR, full             first cell-port symbol after
                                 configuration committed before ``RUN`` and in     ``EV_LOCK`` at symbol 0, no symbol
                                 the acquisition table window                      field past the frame, mean CSI
                                                                                   within 0.5 dB of the channel SNR
``dvbt_talign_agree_2k_g32``     DVB-T 2K, guard 1/32, 25 dB SNR, aligned at       the rule of section 4 for a write
                                 lock; once a symbol numbered 30 to 39 has left,   that agrees, lock and TPS as the
                                 ``C_TALIGN`` names it at the position its tag     other DVB-T tests
                                 gives
``dvbt_talign_pos0_2k_g32``      DVB-T 2K, guard 1/32, 25 dB SNR, as               the realignment rules of section 4
                                 ``dvbt_partial_epoch_2k_g32`` with the write      with no partial frame
                                 three symbol times (277,200 cycles) later, so
                                 that it lands between the requests of positions
                                 67 and 0
===============================  ================================================  ====================================

The checked frames run from the frame after the first one with data on the
cell port to the frame before the last one delivered. A lost symbol is a
sent P2, data or closing symbol of those frames that left neither port. Their
number must equal the dropped jobs of ``G_FFT_STAT``, the ``EV_OVERRUN``
counter and the event net must each count every dropped job, and the first
symbol delivered after a gap must carry the discontinuity flag (architecture
specification, sections 4.3, 6.2 and 6.3). A data cell is right when the
nearest point of the constellation sent is the cell sent. Cells with the
CSI-invalid mark are left out. The 40 dB floor is the noiseless MER of the
requirements, applied to every symbol because each window must hold every
path (architecture specification, section 4.2). The CSI reference is the
SNR of the flat channel, which equals its per-cell SNR.

The defect report gives the DVB-T cases with 1K frames of 8 symbols. The
testbench sends DVB-T at 2K and 8K with frames of 68 symbols only, so the
tests run at 2K. Positions 65 to 67 hold no scattered pilot of phase 0, as
positions 5 to 7 do not in a frame of 8 symbols.

6 Results
=========

``dv/results.txt`` gives the last recorded outcome of every test, with the
commit it ran on, its wall and processor seconds, its suite and the date.
``dv/run_tests.py`` writes ``build/tests/outcomes.json`` at every run, and
``make results`` (``dv/results.py``) merges it into ``dv/results.txt`` and
prints every test that passed before and fails now as a regression. The
figures of earlier runs are listed in section 6.1 and on. Each figure names
the test that measured it.

6.1 Measured figures
--------------------

Every registered test was run on the RTL of the repository at the time of
writing, in the default simulator unless the name says Verilator. The
figures below are the ones the tests printed. First-frame figures come from the
P2 symbols of the first acquired frame. ``t2_awgn_32k`` did not finish inside
its cycle budget in either of its two runs.

=========================  ======  ==============================================  ============  ==========
Test                       Result  Figure                                          Measured      Target
=========================  ======  ==============================================  ============  ==========
``t2_acq_1k``              pass    first P1 event (P1 sent at 3.25 ms)             3.94 ms       none
``t2_acq_1k``              pass    P1 integer, fractional offset (sent 0, 0)       0, -0.0100    none
``t2_acq_1k``              pass    first-frame P2 MER at 25 dB SNR, block          21.47 dB      none
``t2_acq_1k``              pass    first-frame P2 MER at 25 dB SNR, receiver       23.53 dB      none
``t2_acq_1k``              pass    wall time                                       108 s         none
``t2_awgn_1k``             pass    lock                                            10.43 ms      lock
``t2_awgn_1k``             pass    first data cell, frames after the first P1      2             none
``t2_awgn_1k``             pass    data MER at 25 dB SNR, block and receiver       20.83 dB,     none
                                                                                   24.10 dB
``t2_awgn_1k``             pass    P2 MER at 25 dB SNR, block and receiver         21.14 dB,     none
                                                                                   23.50 dB
``t2_awgn_1k``             pass    wall time                                       176 s         none
``t2_l1_early_1k``         pass    lock                                            7.18 ms       lock
``t2_l1_early_1k``         pass    data MER at 25 dB SNR, block and receiver       20.99 dB,     none
                                                                                   24.19 dB
``t2_mer_noiseless_1k``    fail    data MER, block                                 24.02 dB      40 dB
``t2_mer_noiseless_1k``    fail    data MER, receiver                              55.70 dB      none
``t2_mer_noiseless_1k``    fail    P2 MER, block and receiver                      29.98 dB,     none
                                                                                   48.06 dB
``t2_mer_echo_1k``         fail    first-frame P2 MER, block and receiver          5.93 dB,      within
                                                                                   6.04 dB       0.2 dB
``t2_mer_echo_1k``         fail    data MER, block and receiver                    -3.42 dB,     within
                                                                                   10.68 dB      0.2 dB
``t2_pp_change_1k``        fail    data MER at 30 dB SNR, block and receiver       11.47 dB,     none
                                                                                   29.09 dB
``t2_fc_change_1k``        fail    closing-symbol MER at 30 dB SNR, block          23.89 dB      none
``t2_backpressure_1k``     fail    data MER at 30 dB SNR, block and receiver       18.75 dB,     none
                                                                                   29.16 dB
``t2_reset_core_1k``       fail    first read after the core reset (``G_ID``)      0x424F4C44    0x424F4C44
``t2_reset_core_1k``       fail    lock after the reset                            26.7 ms       lock
``t2_reset_adc_1k``        pass    lock after the ADC reset                        20.2 ms       lock
``t2_reset_adc_1k``        pass    data MER at 30 dB SNR, block and receiver       23.10 dB,     none
                                                                                   29.15 dB
``t2_random_init_1k``      pass    data MER at 30 dB SNR, block and receiver       22.12 dB,     none
                                                                                   29.04 dB
``t2_acq_1k_verilator``    pass    every figure identical to ``t2_acq_1k``         same          none
``t2_acq_1k_verilator``    pass    wall time, build and run                        409 s         none
``t2_awgn_32k``            fail    first P1 event (P1 sent at 20.4 ms)             21.07 ms      none
``t2_awgn_32k``            fail    losses of lock before any lock                  2 (57.3 ms,   lock
                                                                                   98.0 ms)
``t2_awgn_32k``            fail    P2 MER at 25 dB SNR, receiver                   23.92 dB      none
``t2_awgn_32k``            fail    simulation time to the watchdog (81.5 M         643 s to      none
                                   cycles), receiver time, on 2 to 8 busy cores    1,733 s,
                                                                                   63 s
=========================  ======  ==============================================  ============  ==========

The failures come from four faults seen at the ports. Some P2 symbols of a
frame, mostly symbols 0 to 4, and the first two data symbols of some frames
leave uncorrelated with the cells sent (MER -6 to -11 dB). On a 0 dB echo the
data symbols leave with a wrong complex gain that changes from symbol to
symbol, while the P2 symbols of the same frame match the receiver. Without
noise the data MER stops at 24 dB. The reset tests and the configuration
change tests fail on the first of these. The 32K test runs far beyond the ten
minutes a test may take.

6.2 Acquisition, timing, loss and FEF tests
-------------------------------------------

The tests of section 5 were run once each in the default simulator on the RTL
of the repository at the time of writing, with the settings they now have
unless the table says otherwise. Figures are the block's beside the float
receiver's (the genie receiver's for the 50 ppm tests). The comparison of
``t2_mer_echo_1k`` and ``cw_dc_1k`` was repeated on the same simulation after
the last change to the receiver.

The results are listed below.

=========================  ======  ============================================================
Test                       Result  Figures
=========================  ======  ============================================================
``t2_mer_echo_1k``         pass    L1 decoded with the repetition code, lock at 16.93 ms; P2
                                   MER 7.93 dB against 7.71 dB (+0.22 dB), data 10.82 against
                                   8.54 dB (+2.28 dB)
``t2_awgn_1k``             pass    data MER 23.44 dB against 24.08 dB, P2 21.31 against 23.02 dB
``sfn_pre_echo_1k``        fail    lock at 16.94 ms kept; window offset -31 (receiver -33), first
                                   path at -36, window 27 samples ahead of the first path
                                   (advance 32); P2 MER 6.49 against 7.41 dB (-0.92 dB), data
                                   8.19 against 8.91 dB (-0.72 dB, target 0.2 dB)
``sfn_pre_echo``           fail    32K, seed 7, bank 6: as ``t2_awgn_32k``, EV_LOSS in WAIT_L1
                                   at 57.3 and 98.0 ms, no lock in 81 M cycles; receiver found
                                   no P1 (300-sample pre-echo); wall time 19 minutes
``echo_inside_guard_1k``   fail    two ``EV_LOSS`` in acquisition, lock at 29.93 ms; L1 port
                                   MER 2.46 dB and data -7.22 dB, 35 testbench errors; the
                                   receiver finds the wrong guard
``echo_past_guard_1k``     fail    no lock, four ``EV_LOSS`` in acquisition; L1 port MER
                                   -4.85 dB; the receiver decodes a wrong L1 (guard 1152, Dx 14)
``p1_edge_hi_plus_1k``     fail    P1 +64.4420 against +64.45 spacings, lock at 10.43 ms, data
                                   MER 23.52 against 24.10 dB; four first-frame P2 symbols
                                   uncorrelated
``p1_edge_lo_plus_1k``     fail    P1 -63.5556 against -63.55 spacings; the uncorrelated P2
                                   symbols of frames 1 and 2 and one EV_LOSS in acquisition,
                                   lock at 13.68 ms, data MER 23.70 against 24.07 dB
``p1_edge_lo_minus_1k``    fail    P1 -64.4492 against -64.45 spacings, lock at 10.43 ms, data
                                   MER 23.97 against 24.04 dB; four first-frame P2 symbols
                                   uncorrelated
``sync_50ppm_plus_1k``     fail    data MER 23.08 dB against the genie's 24.10 dB (-1.02 dB,
                                   target 0.5 dB), first data cell 2 frames after the first P1,
                                   carrier word 19.999 carriers, timing step -0.04 ppm
``sync_50ppm_minus_1k``    fail    data MER 22.99 dB against 24.09 dB (-1.10 dB), 2 frames
``doppler_1k``             pass    lock kept, data MER 16.64 against 16.83 dB
``phase_noise_1k``         pass    lock kept, data MER 19.00 against 19.96 dB
``cw_dc_1k``               pass    lock kept, data MER 23.36 against 22.37 dB (receiver with
                                   blind DC removal, comparison repeated)
``cw_p1_band_1k``          fail    P1 found, all eight L1 decodes implausible although the L1
                                   port MER is 9.24 dB over 72 symbols, no lock; receiver found
                                   no P1
``cw_p1_band_m6_1k``       pass    lock at 10.44 ms, no ``EV_LOSS``; P2 MER 9.54 dB against
                                   10.71 dB, data 9.92 against 8.53 dB (no MER target)
``loss_return_1k``         fail    loss seen 0.61 ms after the cut (bound 14.2 ms), first P1
                                   after the return -40.3074 spacings, data 3 frames after it,
                                   no cell of a lost frame after the loss; 12 first-frame P2
                                   symbols uncorrelated and a second EV_LOSS in re-acquisition
``loss_return_hold_1k``    fail    loss seen 3.36 ms after the cut with the ports held, data 6
                                   frames after the first P1 of the return, four EV_LOSS, one
                                   P2 symbol of a lost frame after the loss
``loss_return_reset_1k``   fail    loss seen 1.46 ms after the cut, first P1 after the return
                                   correct, data 5 frames after it with the reset between
                                   (counted from the return in this run)
``p1_undecodable_1k``      fail    the garbled P1 of frame 5 gave EV_LOSS with no EV_P1_BAD or
                                   EV_P1_MISS; frames 5 to 7 lost
``hold_drop_1k``           fail    ports held 2.5 frames at lock: 8 drops for the 8 symbols
                                   lost, two EV_P1_MISS, a second EV_DISCONT, lock kept;
                                   symbols 22 and 23 of frame 4 with wrong cells (known
                                   issues, section 1), data MER -1.98 dB over 42 symbols
``fef_1k``                 pass    EV_FEF 4 of 4, frames 3 to 8 delivered, data MER 23.26
                                   against 24.09 dB
``fef_miss_1k``            fail    EV_LOSS 7 us after each of the first two EV_LOCK (18.05 and
                                   35.42 ms), a P2 symbol of a lost frame 5 us after a loss;
                                   locked from 47.35 ms, the blanked P1 of FEF part 5 gave
                                   EV_P1_MISS at 51.04 ms but no EV_FEF, the FEF part left on
                                   the L1 port as frame tag 12 and EV_LOSS followed
``p1_sfn_top_2k``          fail    2K, guard 512: acquisition and lock at 24.2 ms kept with no
                                   EV_LOSS; window offset -378 at the end; L1 port MER -4.6 dB
                                   and data -8.3 dB, P2 symbols from frame 5 on do not follow
                                   the sent cells and two later L1 decodes give a wrong
                                   configuration, the 300-sample spread exceeding the Wiener
                                   span of bank 3 around the advance; receiver found no P1
``blind_size_1k``          fail    the carrier flag writes after EV_P1_FOUND are refused
                                   (``pslverr``), the channel stays in WINDOWS
``t2_np2_16_1k``           fail    16 does not fit the 4-bit ``CFG_NP2``; after EV_P1_FOUND no
                                   L1 is decoded before the watchdog
``csi_awgn_1k``            fail    mean CSI P2 +9.39 dB, data +3.75 dB from the per-cell SNR
``csi_echo_1k``            fail    mean CSI P2 +7.66 dB, data -0.75 dB from the per-cell SNR
``mer_carrier_1k``         pass    comparison repeated with a decision-directed receiver: CW
                                   carrier 601 at 12.59 dB (receiver 9.41 dB), 14.1 dB under the
                                   median of 26.71 dB; median 2.62 dB above the receiver's, the
                                   read falling within a period; lowest carrier 426 (the
                                   centre) at 12.45 dB; the end-of-run reads of this run
                                   preceded the stop of the channel threads
=========================  ======  ============================================================

The failures come from the faults below, seen at the ports.

* After the P1 decode that loads a carrier offset of 20 carriers or more, the
  P2 symbols of that same frame leave on the L1 port uncorrelated with the
  cells sent (median MER -3 to -9 dB). Their samples were derotated before the
  offset was loaded. After a loss of lock the CP correlation of that frame
  collapses, a second ``EV_LOSS`` follows and the first data cell comes later.
* A loss of lock in TRACK during acquisition, followed by ``EV_P1_FOUND`` and a
  commit of the acquisition configuration, left the commit outstanding with
  both banks busy (``C_ST_STATE`` 0x1F05), so the channel stayed in WAIT_CFG.
  A restart from a state in which ``ctl_acq`` is already high gives no rising
  edge to free the older bank (section 4 of the register map).
* A garbled P1 at lock gave ``EV_LOSS`` with no ``EV_P1_BAD`` or
  ``EV_P1_MISS``, so three data frames were lost.
* With FEF parts the lock was lost 7 us after ``EV_LOCK`` twice. Once locked,
  a blanked FEF P1 was taken as a miss in a T2 slot, so the FEF part was
  demodulated as a T2 frame. The flywheel counts ``CFG_FEFINT`` frames from
  lock, so its FEF slots fall where the transmitter's do only when lock is
  reached on the right frame of the interval. A P2 symbol of a lost frame
  left 5 us after the loss was seen.
* At 50 ppm the timing step stayed at its nominal value through the test and
  the window offset followed the drift instead. The data MER stayed 1.0 to
  1.1 dB below the genie receiver, about the shortfall of ``t2_awgn_1k``
  without any offset.
* The pilots are turned by the window advance, so the Wiener bank must span
  the whole delay spread above the advance on either side of it. With pilot
  columns six carriers apart this resolves a spread of about 64 samples at
  1K. A pre-echo of 64 samples gives 7 to 9 dB in the block and in the
  receiver, a 300-sample echo at 2K leaves data cells uncorrelated, and no
  lock is reached with a 0 dB echo near the guard at 1K.
* ``blind_size_1k`` and ``t2_np2_16_1k`` need the table-access rule and the
  wider ``CFG_NP2`` field that are being built, and ``csi_echo_1k`` the
  noise-variance correction.
* The receiver's P1 detector found no P1 with a CW at signal power in the P1
  band or with a 0 dB echo at 300 samples, so those tests have no receiver
  figures.

6.3 Sizes, builds and channels
------------------------------

The runs below were made in the simulator's compiled mode on the shared
machine at a load of 23 to 39 on eight cores, two at a time. Processor time
is the simulation's own, and wall time grows with the load. MER figures are
block and receiver, over the symbols both delivered.

=======================  ======  ============================================  ====================  =========
Test                     Result  Figures                                       Lock, first data      Processor
                                                                               cell                  time
=======================  ======  ============================================  ====================  =========
``t2_awgn_1k``           pass    data 22.80 and 24.10 dB, P2 21.19 and         10.43 ms, 2 frames    about 145 s
                                 23.50 dB
``t2_awgn_2k``           pass    data 20.80 and 24.12 dB, P2 19.04 and         13.46 ms, 2 frames    202 s
                                 23.46 dB
``t2_awgn_4k``           pass    data 23.09 and 24.06 dB, P2 20.82 and         13.46 ms, 2 frames    222 s
                                 23.47 dB
``t2_awgn_8k``           fail    lock lost at 17.8 ms before any lock, guard   none                  454 s
                                 not found again before the watchdog
                                 (62.7 ms)
``t2_awgn_8k_ldata8``    pass    8 data symbols a frame (full suite): lock     52.21 ms, 4 frames    595 s
                                 lost at 20.6 ms before any lock, locked on
                                 the second acquisition; data 18.48 and
                                 24.09 dB, P2 12.73 and 23.45 dB
``t2_mer_noiseless_2k``  fail    data 25.68 and 55.71 dB, P2 23.20 and         13.46 ms, 2 frames    198 s
                                 51.65 dB (target 40 dB)
``t2_mer_noiseless_4k``  fail    data 26.68 and 55.60 dB, P2 24.17 and         13.46 ms, 2 frames    212 s
                                 54.43 dB (target 40 dB)
``t2_mer_noiseless_8k``  fail    lock at 19.50 ms lost 0.57 ms later, lost     none kept             487 s
                                 again before a second lock, no data cell
                                 before the watchdog (62.7 ms)
``t2_awgn_1k_nch1``      pass    as ``t2_awgn_1k``                             as ``t2_awgn_1k``     127 s
``t2_awgn_1k_nch3``      pass    as ``t2_awgn_1k``                             as ``t2_awgn_1k``     166 s
``t2_awgn_1k_nch4``      pass    as ``t2_awgn_1k``                             as ``t2_awgn_1k``     238 s
``t2_awgn_1k_max8k``     pass    as ``t2_awgn_1k``                             as ``t2_awgn_1k``     105 s
``t2_awgn_1k_max16k``    pass    as ``t2_awgn_1k``                             as ``t2_awgn_1k``     140 s
``t2_awgn_1k_adc10``     pass    data 22.80 and 24.10 dB, P2 21.18 and         as ``t2_awgn_1k``     138 s
                                 23.50 dB
``t2_awgn_1k_adc14``     pass    as ``t2_awgn_1k``                             as ``t2_awgn_1k``     140 s
``t2_chan2_1k``          fail    channel 0 as ``t2_awgn_1k``; channel 1 data   10.43 ms, 2 frames    159 s
                                 23.71 and 24.15 dB, P2 7.65 and 23.35 dB,     on both
                                 P2 symbols 0 to 3 of its first frame
                                 uncorrelated; no overrun or late job
=======================  ======  ============================================  ====================  =========

``t2_chan4_mixed_32k`` was run to its end (31.3 M core cycles, 78.2 ms,
1,310 s of processor time in the compiled setting) and passed. The three 1K
channels locked at 8.0 ms and delivered 452 data and 247 P2 symbols each,
the 32K channel found P1 at 16.1 ms, locked at 47.2 ms and delivered five
data symbols of two frames, and every cell left once, in order and tagged as
sent. No overrun or late job was counted, in the event counters, on the
event nets or in ``G_FFT_STAT``. The data MER of the 32K channel was 29.06 dB
against 29.18 dB from the receiver. The 1K channels gave 13.52, 7.55 and
28.22 dB of data MER against 29.1 dB from the receiver. The carrier words of
channels 1 and 2 read 0.201 and 0.393 carrier spacings at lock for offsets
of 0.1 and 0.2, and that of channel 3 read 0.310 for 0.3 (see the known
issues). The test has no MER target, so these figures do not fail it.

``t2_chan4_32k`` was also run to its end (31.6 M core cycles, 78.9 ms, 1,207
s of processor time) and passed. The four 32K channels found P1 at 16.1 ms,
locked at 47.2 ms and delivered five to seven data symbols each, every cell
once, in order and tagged as sent, with no overrun or late job counted
anywhere. Their data MER was 29.06 to 29.16 dB against 29.18 to 29.20 dB
from the receiver, and their carrier words read 0.001, 0.098, 0.202 and
0.299 carrier spacings for offsets of 0, 0.1, 0.2 and 0.3. The channel
comparison of this test prints the estimates of the last channel in the log
under the name of channel 0 (carrier offset +0.2989).

Three tests of section 6.1 were also run in the compiled setting:
``t2_reset_core_1k`` passed (252 s), ``t2_pp_change_1k`` passed (198 s) and
``t2_acq_1k_verilator`` passed (581 s with its Verilator build, which later
runs reuse).

``t2_pp_change_8k`` passed in the compiled setting (555 s of processor
time). It locks at 32.05 ms, four frames after the first P1, with the list
of pattern 2 written into bank 0 from the L1 of the acquisition. The L1 of
frame 7 announces the change, the list of pattern 3 is written into bank 1,
and the configuration loads at the start of frame 8 (50.86 ms). The changed
configuration also takes ``L_data`` from 4 to 16, because the testbench gives
it its default of 16. Data MER is 28.99 dB over 29 symbols, 0.09 dB below
the receiver over the 12 symbols that both delivered. P2 MER is 22.94 dB
against 27.93 dB, and the two P2 symbols of the first frame read 16.01 dB
against 27.97 dB. The test has no MER target, so these figures do not fail
it.

6.4 Captures, interrupts and the MER table
------------------------------------------

The tests of section 5.6 and the MER table tests were run once each in the
compiled setting. Their results are listed below.

=========================  ======  ============================================  ==========
Test                       Result  Figures                                       Processor
                                                                                 time
=========================  ======  ============================================  ==========
``cir_capture_1k``         pass    512 taps, two one-shot captures with paths    153 s
                                   60 taps apart (60 expected), echo -5.89 and
                                   -5.84 dB for -6.0 dB sent, receiver -5.92
                                   dB; continuous capture read whole
``cir_capture_32k``        pass    16,384 taps, paths 30 taps apart (30          885 s
                                   expected), echo -5.85 dB in both captures
                                   for -6.0 dB sent, receiver -5.89 dB; lock
                                   at 61.8 ms, 122.7 ms simulated
``cir_capture_miso_1k``    fail    SISO captures of frames 3 and 6: 512 taps,    179 s
                                   second path -4.90 and -4.84 dB against the
                                   receiver's -4.88 and -4.82 dB, 60 taps
                                   apart; MISO capture of frame 4: COUNT 512
                                   against 1,024, DONE, SEQ and the interrupt
                                   after the even job; ``G_CIR_EXP2`` refused
                                   after every capture (known issues, section
                                   1); passed on the RTL of commit 84fd892
``con_capture_1k``         pass    763, 676 and 853 cells stored, 763, 676 and   158 s
                                   693 data cells equal to the output port
``irq_1k``                 pass    14 sources seen and cleared on channel 0,     227 s
                                   ``EV_TIMEOUT`` on channel 1, the line high
                                   at every status read with an enabled bit
                                   and two cycles after 23 enabled event
                                   cycles
``irq_hold_1k``            pass    ``EV_OVERRUN`` and ``EV_DISCONT`` seen and    412 s
                                   cleared, the line high two cycles after 19
                                   enabled event cycles, two jobs dropped by
                                   the hold; rerun on this release
``mer_carrier_1k``         pass    CW carrier 601 at 12.63 dB, median 26.98 dB   153 s
                                   (a partial period), 2.82 dB above the
                                   receiver
``mer_carrier_open_1k``    fail    table MER 27.77 dB (median) below the MER of  137 s
                                   the 34 symbols that left, on the 693
                                   carriers that are data in every symbol; the
                                   carriers at multiples of ``Dx`` are in line
=========================  ======  ============================================  ==========

6.5 DVB-T
---------

The DVB-T runs below were made in the compiled mode on the shared machine,
two at a time, on the block with the guard-interval unit's pilot-phase
detector and frame alignment register. MER figures are block and receiver,
over the symbols both delivered. The data symbols checked are the 68 of the
first locked frame and the first of the next.

===========================  ======  ==============================================  ==============  =========
Test                         Result  Figures                                         Guard found,    Processor
                                                                                     lock            time
===========================  ======  ==============================================  ==============  =========
``dvbt_awgn_2k_g4``          fail    2K 1/4 found by block and receiver, TPS         4.25 ms,        not
                                     decoded, data 24.07 and 24.36 dB (-0.29 dB      38.06 ms        measured
                                     against 0.2 dB), TPS cells 24.33 dB
``dvbt_awgn_2k_g32``         fail    2K 1/32 found, TPS decoded, data 24.14 and      3.51 ms,        338 s
                                     24.39 dB (-0.25 dB against 0.2 dB), TPS cells   31.41 ms
                                     24.24 dB
``dvbt_mer_noiseless_2k``    fail    data 37.71 dB (target 40 dB), receiver 45.59    3.51 ms,        382 s
                                     dB; carriers 845 to 859 19.42 dB, the others    31.41 ms
                                     41.81 dB; TPS cells 41.82 dB
``dvbt_echo_2k``             fail    2K 1/8 found, TPS decoded, data 10.13 and       3.82 ms,        378 s
                                     10.50 dB (-0.37 dB against 0.2 dB), TPS cells   34.26 ms
                                     8.28 dB
``dvbt_loss_2k``             pass    signal cut at 62.83 ms, back at 70.69 ms;       3.51 ms,        745 s
                                     loss seen at 63.76 ms, guard found again at     31.41 ms,
                                     74.39 ms, carrier word 2.00 carriers, first     again 93.69 ms
                                     data frame after the loss 6; data 24.23 dB
                                     over 136 symbols
``t2_dvbt_chan2_1k``         fail    both locked, no overrun or late job, every      channel 1:      407 s
                                     symbol of each channel tagged with its own      3.54 ms,
                                     type on both ports; channel 0 data 23.68 and    31.41 ms
                                     24.05 dB; channel 1 data 24.15 and 24.38 dB
                                     (-0.22 dB against 0.2 dB)
===========================  ======  ==============================================  ==============  =========

The receiver keeps one symbol grid for the whole record, so it does not
follow the signal after the loss in ``dvbt_loss_2k``, and its MER there
(23.85 dB) is not a reference. The ``dvbt_awgn_2k_g4`` figures come from a
run of the same stimulus before a scoreboard fix. Its scoreboard counted the
TPS and data cells of one symbol as the same symbol leaving twice, which the
fix separates, so its testbench verdict is not counted. Every run took more than the three minutes
a CI test should take alone, because the first locked frame starts after
the guard search, a TPS decode that waits for the synchronization word, and
up to one frame for the alignment. The 8K tests of the full suite were not
run.

The first-window runs below were made in the compiled mode on the RTL of
commit 5a7051b, each with ``python3 dv/top/run_top.py --test
dvbt_echo6db_first_2k --fft 2K --build NCH=1`` and the seed given. In all of
them the guard was found at 3.51 ms, TPS was decoded, lock came at 31.41 ms,
and the pilot phase was confirmed with sent symbol 24 of frame 0, the first
TPS symbol checked. The window offset column gives the offset of the first
request, which takes effect at the next symbol, so exactly one checked TPS
symbol leaves with the window on the guard-interval peak. Shortfalls are
in weighted MER against the float receiver, with a margin of 6 dB.

======  ======  ======  ===============================  ===========================  =====================
Seed    Result  Offset  TPS symbol before the request    TPS symbols after it         Data, first locked
                                                                                      frame
======  ======  ======  ===============================  ===========================  =====================
48      pass    +16     5.58 dB (31.72 against 37.30     up to 3.96 dB, mean 0.78 dB  up to 2.39 dB, mean
                        dB)                                                           0.75 dB
49      fail    +20     10.42 dB (26.83 against 37.25    6.02 and 6.16 dB on the      up to 2.06 dB, mean
                        dB)                              next two, mean 0.77 dB       0.61 dB
50      fail    +20     10.39 dB (25.34 against 35.72    5.86 dB on the next one,     up to 1.44 dB, mean
                        dB)                              mean 0.86 dB                 0.71 dB
======  ======  ======  ===============================  ===========================  =====================

The same stimulus without the echo, run by hand from a copy of the test
entry without its echo arguments, left the window where the guard-interval
peak put it and gave the same symbol 5.47 dB below the float receiver
(seed 48) and 0.82 dB above it (seed 49), the following TPS symbols up to
6.02 and 5.51 dB below, and the data up to 3.72 and 2.20 dB below. Seed 48 runs as
``dvbt_echo6db_first_2k`` and seed 49 as ``dvbt_echo6db_first_2k_seed49``.

6.6 MISO
--------

The MISO tests were run in the compiled setting on the RTL of the repository
that first split the pilots of the two transmitters. The figures below are
the ones the last run of each test printed. Receiver figures are those of the
float receiver on the same samples.

=========================  ======  ============================================  ======================  ==========
Test                       Result  Figure                                        Measured                Target
=========================  ======  ============================================  ======================  ==========
``miso_noiseless_1k``      fail    P2, data, closing MER, block                  36.22, 29.39,           40 dB
                                                                                 38.13 dB
``miso_noiseless_1k``      fail    P2, data, closing MER, receiver               47.63, 43.66,           none
                                                                                 44.03 dB
``miso_noiseless_1k``      fail    data MER of the first locked frame,           20.8 to 21.8 dB         none
                                   symbols 8 to 11, carriers 20 to 832
                                   outside 419 to 433
``miso_noiseless_1k``      fail    P2 and data MER of carriers 0 to 19 and       25.8, 25.4 dB           none
                                   833 to 852
``miso_awgn_1k``           fail    lock                                          none, ``EV_LOSS`` 0.3   lock
                                                                                 to 1.0 ms after
                                                                                 ``EV_L1_READY``
``miso_awgn_1k``           fail    first-frame P2 MER, block and receiver        17.02, 17.17 dB         within
                                                                                                         0.2 dB
``miso_l1_1k``             pass    L1 decoded as sent from MISO P2 cells         yes                     yes
``miso_l1_1k``             pass    first-frame P2 MER, block and receiver        17.21, 17.18 dB         within
                                                                                                         0.2 dB
``miso_switch_1k``         fail    ``EV_LOSS`` at the first MISO P1 (S1 = 1)     13.68 ms                lock kept
``miso_switch_1k``         fail    MISO acquisition, ``EV_LOSS``                 20.18 ms                lock
``miso_switch_1k``         fail    data frames delivered                         3, 9 to 12              3 to 12
``miso_switch_1k``         fail    P2 and data MER of the delivered symbols,     -0.65, -0.59 dB         none
                                   block against receiver
``miso_noiseless_32k``     pass    P2, data, closing MER, block                  47.28, 42.91,           40 dB
                                                                                 43.54 dB
``miso_noiseless_32k``     pass    P2, data, closing MER, receiver               52.76, 44.83,           none
                                                                                 46.21 dB
``miso_noiseless_32k``     pass    lock, simulation processor time               61.8 ms, 959 s          lock
``miso_awgn_32k``          fail    P2, data, closing MER, block                  17.16, 19.49,           within
                                                                                 17.22 dB                0.2 dB
``miso_awgn_32k``          fail    P1 found by the receiver                      none                    every P1
``miso_awgn_32k``          fail    lock, simulation processor time               61.9 ms, 883 s          lock
=========================  ======  ============================================  ======================  ==========

The carrier figures of ``miso_noiseless_1k`` were taken from the cells it
dumps, against the cells sent. Its centre carriers (419 to 433) carry the DC
error of the SISO case. An earlier run of ``miso_noiseless_32k`` with the
MISO acquisition on bank 3 (P2 bank 4) failed with P2 MER 25.04 dB, its
acquisition-frame P2 symbol reaching 19.04 dB. In ``miso_awgn_1k`` the float
receiver reaches only 19.6 dB on data cells, because an Alamouti pair is
combined with the channels of its own two carriers, and with the second
transmitter 24 samples late its channel turns by 0.15 rad from one carrier of
a pair to the next. In ``miso_awgn_32k`` (second transmitter 768 samples
late) the block locked and kept lock, but the float receiver found no P1, so
no figure could be compared. Its detector runs with a threshold of 0.6
against the block's 0.25, and the cause was not analysed further.

``miso_l1_1k`` was run once more after the later changes of the other units
were merged. It then failed. L1 was decoded from the first frame, the
configuration loaded during the acquisition, lock came at 7.19 ms, and every
P2 and data symbol of the second frame left uncorrelated with the cells sent
(median MER -3.1 to -6.8 dB). ``miso_noiseless_1k`` gave the same figures
as before on that merge (P2, data and closing MER 36.21, 29.38 and 38.11 dB).
``miso_awgn_1k`` again did not lock. Its first-frame P2 MER was 17.23 dB
against 17.16 dB from the receiver, and the P2 symbols of the frame after
each acquisition left uncorrelated, so the stand-in refused their L1 and
``EV_LOSS`` followed.

6.7 Full-suite runs and the echo comparison
-------------------------------------------

The runs below were made in the compiled setting on the shared machine, at
most two at a time, on the RTL of the repository at the time of writing.
Wall times are those of a loaded machine. Figures are the block's beside the
float receiver's on the same samples, over the symbols both delivered.

=========================  ======  ==============================================  ==============
Test                       Result  Figures                                         Wall time,
                                                                                   processor
=========================  ======  ==============================================  ==============
``t2_mer_noiseless_32k``   fail    first P1 at 21.07 ms and the configuration      4,591 s,
                                   loaded, then the control unit stays in GI to    1,845 s
                                   the watchdog at 203.84 ms (``C_ST_STATE``
                                   0x1506), no guard found, no timeout, nothing
                                   on either port; the receiver finds every P1,
                                   FFT 32768 and guard 4096 (estimate MER P2
                                   48.97, data 43.00, closing 45.34 dB)
``sfn_pre_echo``, 32K,     fail    as ``t2_mer_noiseless_32k``: P1 at 21.10,       4,752 s,
seed 7                             41.48 and 61.87 ms, then GI to the watchdog;    1,841 s
                                   the receiver finds no P1 under the 300-sample
                                   pre-echo, so nothing is printed beside the
                                   block's detections
``t2_mer_echo_1k``         fail    P2 MER 7.93 against 8.29 dB (-0.36 dB), data    458 s, 203 s
                                   10.95 against 10.82 dB (+0.14 dB); first
                                   frame P2 8.69 against 10.84 dB
``t2_awgn_1k``             pass    P2 MER 21.31 against 23.02 dB, data 23.48       509 s, 186 s
                                   against 24.09 dB (printed, not checked)
``t2_awgn_32k``, stopped   fail    P1 at 21.07 and 41.46 ms, still in GI at        856 s, not
at 60 ms                           51 ms, no cell on either port; the receiver     measured
                                   stopped on the short record (no guard found)
``sync_50ppm_plus_1k``     pass    data MER 23.92 dB against the genie's 24.11     188 s, 151 s
                                   dB (-0.18 dB, target 0.5 dB), first data cell
                                   2 frames after the first P1
``sync_50ppm_plus_16k``    fail    lock at 62.5 ms, carrier word +20.0014          1,973 s,
                                   carriers, timing step -50.46 ppm; data MER      687 s
                                   22.78 dB against the genie's 24.05 dB (-1.27
                                   dB), P2 21.19 against 22.83 dB, first data
                                   cell 5 frames after the first P1; the
                                   receiver decides guard 2,432 for 2,048 sent
``sync_50ppm_minus_16k``   fail    lock at 62.5 ms, carrier word -19.9990          2,619 s,
                                   carriers, timing step +49.49 ppm; data MER      719 s
                                   22.43 dB against the genie's 24.08 dB (-1.64
                                   dB), P2 20.84 against 22.88 dB, first data
                                   cell 5 frames after the first P1; the
                                   receiver decides guard 2,432 for 2,048 sent
``dvbt_awgn_2k_g32``       fail    data MER 24.14 against 24.39 dB (-0.25 dB),     644 s, 425 s
                                   guard, TPS and lock correct; carriers 845 to
                                   859 at 17.64 dB, the others at 24.28 dB
``cir_capture_1k``         pass    echo -5.88 dB for -6.0 dB sent, receiver        374 s, 160 s
                                   -5.92 dB, path spacing 60 taps in both
``sfn_pre_echo_1k``        fail    P2 MER 6.40 against 7.51 dB (-1.11 dB), data    482 s, 213 s
                                   8.29 against 8.71 dB (-0.42 dB); window offset
                                   -32, receiver -33, first path at -36
=========================  ======  ==============================================  ==============

The requirements' example ``make test TEST=sfn_pre_echo FFT=32K SEED=7`` runs
``run_top.py --test sfn_pre_echo --fft 32K --seed 7``, the stimulus of
``sfn_pre_echo_32k``. On the RTL of commit ``be04f16`` (default build) it
ran to the watchdog at 203.84 ms in 6,149 s of wall time and printed the
block's P1 detections (21.10, 41.49 and 61.87 ms, fraction -0.030
spacings), the guard found at 77.55 ms, the CP check at 85.83 ms, lock at
163.79 ms, carrier word -0.0002 carriers, timing step +0.24 ppm, and MER
P2 6.78 dB over 5 symbols and data 6.27 dB over 4 symbols, with one frame
delivered of the three needed. Nothing is printed beside them, because the
float receiver finds no P1 under the 300-sample 0 dB pre-echo.

Before these runs the float receiver kept the window shift of the first frame
for the whole record, while its frame timing restarts at every P1. Under the
0 dB echo of ``t2_mer_echo_1k`` its P1 timing moved by -3 to +16 samples from
frame to frame, which moved the paths out of the span of bank 1 on most
frames. On the same simulation it then gave 8.54 dB on data and 7.62 dB on
P2, 2.42 and 0.30 dB below the block, and the test passed on a receiver that
was the weaker. With the window of every frame placed on that frame's own first path
(section 3), the receiver gives 10.82 and 8.29 dB, and the test fails on P2.
The first-frame P2 symbols are 2.15 dB below the receiver, and the later
frames 0.24 dB (computed from the cells that the test dumps). On ``t2_awgn_1k`` and on the genie receiver of
``sync_50ppm_plus_1k`` the change moves the receiver by 0.01 dB, and the
DVB-T path of the receiver, which keeps one symbol grid, is not changed
(``dvbt_awgn_2k_g32`` gives the same figure before and after). Away from
the centre carriers the block's DVB-T cells are 0.11 dB below the receiver
(carriers 845 to 859 left out of the cells that the test dumps).
On the pre-echo of ``sfn_pre_echo_1k`` the receiver's data MER moves from
8.90 to 8.71 dB and its P2 MER from 7.50 to 7.51 dB, so the block's misses
there become -1.11 and -0.42 dB.

The full-suite tests ``t2_mer_noiseless_16k``, ``t2_mer_echo_32k``,
``echo_inside_guard_32k``, ``echo_past_guard_32k``, ``dvbt_awgn_8k_g4``,
``dvbt_awgn_8k_g32``, ``dvbt_mer_noiseless_8k`` and ``dvbt_echo_8k`` were
not run on this RTL, because each 32K run to the watchdog took 80 minutes
of wall time on the shared machine.

6.8 Corruption and hang tests
-----------------------------

The tests of section 5.9 were run on the RTL of this release, two at a time
on the shared machine, ``loss_return_1k`` and ``mer_carrier_1k`` on the
default build as registered and the others on the one-channel build.
``csi_causal_1k``, ``csi_high_snr_1k``, ``cp_half_carrier_1k``,
``fef_long_miss_1k`` and ``fef_miss_acq_1k`` ran first on an earlier state
of the testbench and again on the final one, with the same verdicts and
figures. ``csi_restart_1k`` failed on an earlier RTL, which gave
no-estimate cells full-scale CSI, and its row gives the run on the RTL of
this release. ``csi_causal_1k`` and ``csi_causal_dy4_1k`` were run again
after the equalizer's causal factor took the time filter's restart at each
frame and the firmware stand-in's ``C_EQCFG`` became 8, and again after the
noise estimate restarted at the first window move after lock (equalizer
specification, section 3.5). Their rows give the last run. The four FEF
rows were run again on the RTL of this release. ``fef_miss_acq_1k`` and
``fef_long_miss_acq_1k`` were run once more after a refuted acquisition P1
became a re-anchor (guard-interval unit specification, section 4.2), on
commit ``7425421``, and their rows give that run. Before it both restarted
with ``EV_LOSS`` at 11.56 ms, when the T2 P1 after the blanked FEF P1 was
refuted, and locked at 33.30 ms, which failed the second. The testbench
does not log the check, so that the same P1 now re-anchors the frame is
inferred from the same stimulus and the absence of the restart.
``loss_return_1k`` was run on the same commit, and its row gives that run.
The other tests of the P1 timing check and of FEF parts passed on that
commit as well: ``loss_return_reset_1k`` (first lock at 10.43 ms, no
``EV_LOSS``), ``fef_1k`` (lock at 18.06 ms), ``fef_miss_1k`` (two
``EV_P1_MISS`` at lock, no ``EV_LOSS``), ``fef_phase_unknown_1k`` (lock
at 36.49 ms, first data cell in frame 9), ``fef_phase_unknown_miss_1k``
(lock at 31.05 ms, frames 8 to 12 delivered) and ``fef_acq_1m7_1k`` (lock
at 97.53 ms, first data cell in frame 4, 1,401 s of processor
time).
``fef_acq_1m7_1k`` (section 5) simulates about five times the core cycles
of a 1K run at 1.85 MS/s. It passed in 2,460 seconds in the full-suite run
on commit ``ee8cccf`` (``dv/results.txt``).
Processor time is the simulator's plus the receiver's, which the shared
machine does not stretch as it does wall time. The results are listed below.

=============================  ======  ==============================================================  =========
Test                           Result  Figures                                                         Processor
=============================  ======  ==============================================================  =========
``csi_causal_1k``              pass    mean CSI -0.15 dB (P2) and -0.28 dB (data) from the per-cell    130 s
                                       SNR
``csi_causal_dy4_1k``          fail    -0.59 dB (P2) and -0.55 dB (data)                               150 s
``csi_high_snr_1k``            fail    CSI 36.12 dB on every cell against 45.0 dB, 50,095 cells at     154 s
                                       full scale; the block's data cells 40.8 dB
``csi_restart_1k``             pass    no cell at full-scale CSI without the invalid mark on either    384 s
                                       port
``cp_half_carrier_1k``         pass    P1 +10.5013 against +10.5, lock at 10.43 ms                     152 s
``cp_step_half_1k``            fail    lock at 13.68 ms with the carrier word at +10.5009 against      179 s
                                       +10.5, data MER 0.06 dB below the receiver; P2 symbols 0 to 3
                                       of frame 2 follow no sent symbol (known issue)
``fef_phase_unknown_miss_1k``  pass    the gate of the missed FEF P1 releases no window, lock at       319 s
                                       31.05 ms after the FEF P1 of part 1, frames 8 to 12 delivered,
                                       no stray symbol
``fef_miss_acq_1k``            pass    no ``EV_LOSS``, lock at 22.43 ms, frames 4 to 8 delivered, no   327 s
                                       stray symbol
``fef_long_miss_1k``           pass    the missed FEF P1 gives one ``EV_P1_MISS``, no ``EV_LOSS``,     378 s
                                       lock at 22.43 ms, frames 4 to 9 delivered, no stray symbol
``fef_long_miss_acq_1k``       pass    no ``EV_LOSS``, lock at 22.43 ms, frames 4 to 8 delivered, no   443 s
                                       stray symbol
``dvbt_talign_move_2k``        fail    partial frame of 39 symbols (58,946 cells) unmarked; the        599 s
                                       complete frame after it passes
``mer_carrier_1k``             pass    table minus receiver over the same 16 symbols: median           290 s
                                       -0.05 dB (limit 0.42 dB), largest -3.48 dB at carrier 425
                                       (limit 6.14 dB)
``miso_backpressure_1k``       pass    23,974 MISO cells compared, none outside the limit              146 s
``miso_cp_run_1k``             fail    44 cells of the pair around the run outside the limit,          142 s
                                       none marked
``loss_return_1k``             pass    both timeouts off, one ``EV_LOSS`` after the cut, lock again    421 s
                                       after the return at -40.30 carriers, no symbol left unmatched
=============================  ======  ==============================================================  =========

6.9 Line and branch coverage
----------------------------

Line and branch coverage is measured by ``make coverage`` (``dv/coverage.py``).
Every simulation of the selected tests is built in Verilator with line
coverage, the data of all runs are merged, and the lines and branches of the
design files are counted. The formal proofs simulate nothing and the mutant
rows simulate mutated copies, so both are left out. A file of
``rtl/bol_demod.f`` that no test of the run compiled is named and fails the
run. Lines listed in ``dv/coverage_exclusions.txt``, each with its reason,
are left out of both counts. The script takes ``--jobs`` (``make coverage
JOBS=N``), ``--test``, ``--skip``, ``--keep``, which adds to the data of an
earlier run, and ``--no-run``, which only merges.

The coverage run of this release did not cover the CI suite, so the figures
below are partial and do not show the 90 % target met. Every run measured the
RTL of commit ee8cccf, which no later commit of the branch changed. The runs
were made on the shared machine, three tests at a time, and are listed below.

====  ==================================================  =======  ===============================================
Run   Command                                             Commit   Tests
====  ==================================================  =======  ===============================================
1     ``make coverage JOBS=3``                            07e706b  the CI suite, stopped after 34 tests (below)
2     ``python3 dv/coverage.py --keep --jobs 3 --test     9c90cfe  every test of the ``ctl``, ``csr``, ``cell``,
      G``, one run per group G                                     ``rsmp`` and ``gi`` lists
3     ``python3 dv/coverage.py --keep --jobs 3`` with     9c90cfe  the ``trk``, ``eq``, ``fft`` and ``chest``
      every other list skipped                                     lists, stopped after 11 of 87 tests
4     ``python3 dv/coverage.py --keep --jobs 3 --test     8f407ad  ``gi_win``, ``gi_win_fef`` and
      'gi_win*' --skip gi_win_slip --skip gi_win_p1``              ``gi_win_random_init`` again (below)
5     ``python3 dv/coverage.py --keep --jobs 3 --test     8f407ad  the eleven ``trk`` tests at 1K
      'trk_*' --skip '*32k*' --skip '*8k*'``
====  ==================================================  =======  ===============================================

The figures were merged by ``python3 dv/coverage.py --no-run`` at commit
5daa1be, which counts each branch arm once per place in the source.
Runs 4 and 5 used the unit testbenches of commit 8f407ad.

Run 1 was stopped because its order, longest first, gave the P1 sweeps most
of the time. Every top-level test of run 1 failed at its build, because
Verilator 5.052 stopped with an internal error on the CSI decode of the
testbench package, which raised a real to an integer power. Commit 638e0b2
rewrote it with a real exponent (the same value for all 32,768 words in the
default simulator), after which the build of ``bol_tb`` with coverage passes
elaboration. Its C++ build did not finish in 20 minutes on the loaded
machine, so no top-level test was run with coverage. Of the ADC and P1 tests,
run 1 completed ``adc_agc_track``, ``adc_dropout``, ``adc_fef``, ``adc_gear``
and ``p1_noise_model``. ``adc_fifo``, ``p1_sfn_300_sweep`` and
``p1_sfn_512_sweep`` reached their wall-clock limits and left the data of the
simulations they had finished (two ratios and two seeds each), and
``p1_awgn``, ``p1_cw_used`` and ``p1_cw_unused`` reached theirs with no data.
The other ADC and P1 tests were not run, so the P1 figures come from four
SFN simulations alone.

In run 2 ``csr_regs`` and ``csr_regs_rinit`` reached their 300 s limits while
Verilator was still building them, so ``bol_csr`` was not measured.
``gi_win``, ``gi_win_fef`` and ``gi_win_random_init`` failed in the coverage
build with an offset reported as not the one set. The window scoreboard took
the rise cycle of a request in a second process at the same clock edge, and
the coverage build ran the check first. The testbench before the shared
include files failed the same way. Commit 8f407ad takes the rise cycle in the
checking process, and the three tests then passed in the default simulator,
in Verilator and in the coverage build with the figures they printed before.
Run 4 repeated them on that testbench.

Run 3 took its tests longest first. It completed ``eq_csi_wiener_8k``,
``eq_csi_wiener_b3_rand``, ``eq_csi_wiener_8k_first``, ``eq_csi_causal_8k``,
``eq_csi_amp_ratio_8k``, ``chest_switch_dy1``, ``chest_full_rate``,
``chest_causal_dx6_dy16`` and ``chest_miso_full_rate``, and
``fft_sched_4x32k`` and ``fft_sched_mixed`` reached their 600 s limits with no
data, before it was stopped to leave time for runs 4 and 5.

The figures of each unit are listed below. A unit's figures count only the
files that the run compiled, and the files it did not compile are named
after the table.

==========  ==================  ==================  ========================================
Unit        Lines               Branches            Tests that gave data
==========  ==================  ==================  ========================================
``adc``     98.0 % (433/442)    98.6 % (136/138)    ``adc_agc_track``, ``adc_dropout``,
                                                    ``adc_fef``, ``adc_gear``, ``adc_fifo``
                                                    in part (run 1)
``cell``    100.0 % (277/277)   100.0 % (106/106)   every ``cell`` test, ``ctl_gen_burst``
``chest``   93.9 % (1343/1431)  89.6 % (389/434)    four of 29 (run 3)
``common``  100.0 % (26/26)     87.5 % (14/16)      every run
``ctl``     100.0 % (174/174)   98.7 % (77/78)      every ``ctl`` test
``eq``      94.6 % (600/634)    84.4 % (179/212)    five of 19, all at 8K (run 3)
``gi``      98.5 % (1032/1048)  96.9 % (312/322)    every ``gi`` test
``p1``      98.2 % (1177/1199)  95.5 % (273/286)    four SFN simulations (run 1)
``rsmp``    99.0 % (287/290)    93.9 % (62/66)      every ``rsmp`` test
``trk``     98.6 % (2117/2146)  95.3 % (345/362)    eleven of 22, those at 1K (run 5)
``csr``     not measured        not measured        none (run 2)
``fft``     not measured        not measured        none (run 3)
top         not measured        not measured        none (run 1)
all         97.4 %              93.7 %              the units above
==========  ==================  ==================  ========================================

The run left 16 files of ``rtl/bol_demod.f`` with no coverage point: the top
level ``bol_demod.v``, the four files of ``bol_csr``, the ten files of
``bol_fft`` and ``bol_cell_mux.v``. The last was compiled by ``cell_mux`` but
holds instances and one continuous assignment, which the simulator does not
count. The run therefore fails, as it must.

Three units lie below 90 % of branches. In ``eq`` the unreached arms are the
MISO pairing of ``bol_eq_pair`` and the Alamouti sums of ``bol_eq_cell``,
the QPSK, 16QAM and 64QAM grid settings of ``bol_eq_mer`` and the P2, causal
and clamped noise factors of ``bol_eq_nv``. The tests that drive them
(``eq_miso_*``, ``eq_cells_*`` and ``eq_factor_clamp``) did not run. In
``chest`` they are the centre-carrier measurement of ``bol_chest_centre`` and
``bol_chest_centre_avg``, the restart and drop handling of the delay in
``bol_chest_ctrl`` and the saturation of the column recursion in
``bol_chest_col``, which ``chest_centre``, ``chest_restart``, ``chest_drop``
and the other chest tests not run drive. In ``common`` they are the two arms
of ``bol_ram_sp`` for an address past ``DEPTH``.

No exclusion was added, and ``dv/coverage_exclusions.txt`` does not exist.
The unreached code named above lies in cases that the tests of the run did
not drive, and none of it was shown to be unreachable by construction. The
arms of ``bol_ram_sp`` for an address past ``DEPTH`` are the only candidates
seen, and they were left in because the depth of every instance was not
checked.

The top-level testbench also holds two covergroups, built in this release as
a start on the cover points of a test plan. ``cg_acq`` samples the
acquisition state of channel 0 at each change, with a bin per state and bins
for the steps into T2 and DVB-T acquisition, into lock, from lock to restart
and from an acquisition state to restart. ``cg_tags`` samples the symbol
type, discontinuity, MISO and acquisition fields of the first beat of each
symbol on either port. Each test prints both figures, for example
``t2_awgn_1k`` gave 75.0 % of the acquisition bins and 37.5 % and 60.0 % of
the tag bins on the cell and L1 ports. No goal is set for either, and the
figures of separate tests are not merged. Verilator 5.052 built covergroups
of the same form in a small check but counted no bin (0.0 %), and the
top-level testbench was not built in Verilator with them.
=======
6.10 L1 code, CSI reference and re-acquisition on a new sampling clock
----------------------------------------------------------------------

The tests below were run after the change of the L1 bit order and of the
stand-in's weights for cells without CSI (section 2.2), one at a time on
the one-channel build. Each was run once, on its listed seed.

==========================  ======  ===========================================================  =========
Test                        Result  Figures                                                      Processor
==========================  ======  ===========================================================  =========
``t2_awgn_1k``              pass    every L1 right (3 single-frame decodes after lock); data     112 s
                                    MER 0.05 dB and P2 0.13 dB below the receiver
``t2_mer_echo_1k``          fail    every L1 right (3 after lock); P2 0.38 dB and data 0.57 dB   168 s
                                    below the receiver against 0.2 dB
``echo_inside_guard_1k``    fail    every L1 right (3 after lock), window check met; P2 1.93     188 s
                                    dB and data 1.02 dB below the receiver against 0.2 dB
``miso_l1_1k``              pass    L1 decoded as sent from three MISO copies; P2 +0.02 dB       71 s
                                    from the receiver
``t2_pp_change_1k``         pass    the change of pattern followed, every L1 right (5 after      194 s
                                    lock); P2 0.44 dB and data 0.11 dB below the receiver
``sfn_pre_echo_1k``         pass    every L1 right (3 after lock); P2 +1.16 dB and data +0.01    200 s
                                    dB from the receiver
``fef_miss_1k``             pass    every L1 right (10 after lock); P2 0.14 dB and data 0.12     424 s
                                    dB below the receiver
``csi_awgn_1k``             pass    mean CSI +0.30 dB (P2) and +0.05 dB (data) from the          104 s
                                    channel's SNR; +2.36 and +1.04 dB from the delivered cells
``csi_high_snr_1k``         fail    mean CSI -2.94 dB (P2) and -2.98 dB (data) from the          137 s
                                    channel's SNR; +0.33 and +0.12 dB from the delivered cells
``loss_return_sro_1k``      pass    loss seen at 18.47 ms, first P1 of the return at -40.3037    388 s
                                    spacings, data two frames after it; timing step +48.69 ppm
                                    at the second lock and +49.74 ppm at the end for -50 ppm
==========================  ======  ===========================================================  =========

With the earlier bit order and equal weights for cells without CSI, the
acquisition L1 of ``echo_inside_guard_1k`` was decoded over three frames
with ``CFG_FRAME`` one bit wrong (17 data symbols for 16). The stand-in
configured the block with it, and the run ended with data MER -8.08 dB, two
``EV_P1_MISS`` and 35 testbench errors. The same run on the testbench
before any change of this section gave the same figures. A replay of the
stand-in's decoder on the L1 cells that run dumped gave one or two wrong
bits in every acquisition frame with equal weights and none with the
stand-in's own weights.

7 Not Built
===========

The following part of the plan was not built: a P1 detection-rate count over
100 frames at the top level (the rates are measured in the P1 unit
testbench). The testbench's L1 carries no FEF length, so the
stand-in is given it as a setting.
