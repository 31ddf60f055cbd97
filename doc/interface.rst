==============================
Bolero-DEMOD Interface
==============================

1 Block
=======

``bol_demod`` is the top module. It has three build parameters.

=================  ========  =========  ==============================================
Parameter          Default   Range      Meaning
=================  ========  =========  ==============================================
``NCH``            2         1 to 4     channels, each with its own ADC
``MAX_FFT_LOG2``   15        13 to 15   largest FFT size, log2 (8K to 32K)
``ADC_W``          12        10 to 14   ADC word width, per part
=================  ========  =========  ==============================================

2 Ports
=======

2.1 Clocks and resets
---------------------

The ports below are listed per channel where their width contains ``NCH``.
Channel ``c`` occupies bits ``[c*W +: W]`` of a vector of ``NCH*W`` bits.

=====================  =====  ===========  ===================================================
Port                   Dir    Width        Description
=====================  =====  ===========  ===================================================
``clk``                in     1            core clock, 400 MHz
``rst_n``              in     1            core reset, active low, asynchronous assert
``adc_clk``            in     NCH          ADC clock of each channel, 48 MHz
``adc_rst_n``          in     NCH          ADC reset of each channel, active low
=====================  =====  ===========  ===================================================

2.2 ADC and tuner
-----------------

The ADC inputs are sampled on the rising edge of the channel's ``adc_clk``.
The tuner gain word is driven from the core clock and changes at most once
every 16 core cycles. A sample that arrives while the channel's FIFO is full
is dropped, and every dropped sample raises ``EV_FIFO_OVF`` once, at the third
or fourth core rising edge after its ADC edge or later. The event counter
therefore equals the number of drops, with the following exceptions:

* the counter saturates at 0xFFFF, which an output stall reaches after
  1.37 ms of drops at 48 MHz;
* a counter clear in the cycle of an event wins, and that drop is not counted;
* drops made before a core reset, which clears the counter with them
  (section 6);
* a core clock slower than the ADC clock, which is outside the specification
  (bol_adc ADC Front End, section 2.1).

The overflow count of the channel status (``adc_stat[63:54]``) is a separate
10-bit count that saturates at 1023 and is cleared only by a core reset, so it
and the event counter differ after a clear of either or past either limit.

=====================  =====  ===========  ===================================================
Port                   Dir    Width        Description
=====================  =====  ===========  ===================================================
``adc_i``              in     NCH*ADC_W    in-phase sample, two's complement
``adc_q``              in     NCH*ADC_W    quadrature sample, two's complement
``tuner_gain``         out    NCH*10       tuner gain, gain in dB = word / 16
=====================  =====  ===========  ===================================================

2.3 APB4 slave
--------------

The APB4 slave is synchronous to ``clk``. ``pprot`` is ignored.

=====================  =====  ===========  ===================================================
Port                   Dir    Width        Description
=====================  =====  ===========  ===================================================
``psel``               in     1            select
``penable``            in     1            access phase
``pwrite``             in     1            write
``paddr``              in     24           byte address, bits 1 and 0 ignored
``pwdata``             in     32           write data
``pstrb``              in     4            byte strobes of a write
``pprot``              in     3            protection, ignored
``prdata``             out    32           read data, valid with ``pready``
``pready``             out    1            transfer done, low during core reset
``pslverr``            out    1            error, valid with ``pready``
=====================  =====  ===========  ===================================================

2.4 AXI4-Stream ports
---------------------

Both stream ports are synchronous to ``clk`` and follow the AXI4-Stream rules.
``TVALID`` is low while the core domain is in reset. The cell port carries
data cells to the demapper. The L1 port carries P2 cells (T2) and TPS cells
(DVB-T) to the L1 decoder.

=====================  =====  ===========  ===================================================
Port                   Dir    Width        Description
=====================  =====  ===========  ===================================================
``cell_tvalid``        out    1            cell port valid
``cell_tready``        in     1            cell port ready
``cell_tdata``         out    48           equalized cell and CSI, see 3.1
``cell_tuser``         out    48           cell tags, see 3.2
``cell_tid``           out    2            channel
``cell_tlast``         out    1            last cell of a symbol
``l1_tvalid``          out    1            L1 port valid
``l1_tready``          in     1            L1 port ready
``l1_tdata``           out    48           as ``cell_tdata``
``l1_tuser``           out    48           as ``cell_tuser``
``l1_tid``             out    2            channel
``l1_tlast``           out    1            last cell of a symbol
``irq``                out    1            interrupt, level, active high
=====================  =====  ===========  ===================================================

3 Stream Formats
================

3.1 TDATA
---------

Every beat carries one cell.

=========  =======  ====================================================================
Bits       Field    Format
=========  =======  ====================================================================
[15:0]     I        equalized in-phase part, signed Q3.12, constellation units
[31:16]    Q        equalized quadrature part, signed Q3.12
[47:32]    CSI      ``|H|^2 / sigma^2`` of the cell, IEEE 754 binary16, sign bit zero
=========  =======  ====================================================================

Constellations have unit average power, so a 16QAM point of value 3 lies at
``3 / sqrt(10)``.

CSI is the estimated signal-to-noise ratio of the cell as a linear power
ratio: the power of a unit-power constellation point through the cell's
channel estimate over the noise variance, both in the same units
(``|H_k|^2 / sigma^2``). The noise variance is corrected for the noise of the
channel estimate with the factors loaded with the Wiener banks, so that the
mean CSI of a symbol's data cells matches the mean per-cell SNR of the channel.

The field is a half-precision floating-point number (IEEE 754 binary16) with
the sign bit zero, so CSI is ``2^(E - 15) (1 + F / 1024)`` with the exponent
``E`` in bits [46:42] and the fraction ``F`` in bits [41:32]. Its relative
step is at most 2^-10 (0.004 dB), so rounding to nearest is within 2^-11
(0.002 dB), over the whole range from 2^-14 (-42.1 dB) to 65,504 (48.2 dB). A
smaller CSI reads 0x0000, which is also the CSI of a zero
channel estimate. A larger one reads 65,504 (0x7BFF) with the CSI-invalid
flag of the tag. Subnormals, infinities and NaN never occur.

A cell with no noise estimate reads the nominal CSI of 1.0 (0x3C00) with the
CSI-invalid flag, so that a decoder that weights cells by CSI gives it equal
weight. This holds for every cell of a symbol that follows no continual
pilot since the reset or restart, such as the L1 cells of acquisition frames
when P2 symbols carry no continual pilots and the TPS cells of DVB-T symbols
of an acquisition configuration or windowed before the scattered-pilot phase
is confirmed. The first symbol whose continual pilots start the
estimate also carries the flag on every cell. Its cells before the first of
those pilots read 1.0, and its later cells carry the running estimate of the
pilots below them, which a decoder of that symbol may still use. The
following symbols carry the flag on every cell until the estimate rests on
``2^CTL_NVSH`` continual pilots (256 at the firmware value 8), with the CSI
of that estimate, because an average of fewer pilots spreads beyond the CSI
accuracy. At the reset value of 0 one pilot is enough, so no symbol after
the first carries the flag. At the firmware value the flag covers 14 to 20
data symbols at 1K, by pilot pattern, and at most two at 8K and above. These
spans count from the restart, or from a later restart of the noise estimate
by an early window move, which can come up to five data symbols after it
(equalizer specification, section 3.5). P2 symbols add no continual pilots
but are flagged by the same rule. When the data symbols of the first locked frame hold fewer than
``2^CTL_NVSH`` continual pilots (10 data symbols at 1K, for example), the P2
cells of the second frame therefore carry the flag too (equalizer
specification, section 3.7). Every cell of a symbol whose
channel estimate had a pilot column without any observation also carries the
flag, with a CSI of zero, so a decoder that
weights cells by CSI erases them. Such a column is zero, so the cell values
of that symbol are not reliable. This happens to the
symbols of a DVB-T partial frame, to a symbol that a cut DVB-T frame leaves
without its later observations, and to the first ``Dy - 1`` symbols after a
restart or a dropped job in causal mode. The
equalizer specification gives the rule in sections 3.5 to 3.7.
Both cells of an Alamouti pair equalized alone are erased in the same way
(section 3.2).

3.2 TUSER
---------

The tags identify each cell. In DVB-T the symbol field is the position in
the DVB-T frame once the frame is aligned. Before that it is a running count
from the guard-interval result, corrected so that its value modulo 4 is the
scattered-pilot phase (guard-interval unit specification, section 4.4).
Firmware names a TPS symbol to ``C_TALIGN`` by the symbol and frame fields of
its tag. The job tag's ``JT_NOPHASE`` flag, which marks a DVB-T symbol windowed
before the scattered-pilot phase was confirmed, is not carried in TUSER. A
TPS decoder tells the symbols estimated with a wrong phase by the discontinuity
flag of the symbol that follows them (guard-interval unit specification,
section 4.4).

=========  ===========  ================================================================
Bits       Field        Meaning
=========  ===========  ================================================================
[14:0]     cell index   data cell index within the symbol, from 0 in carrier order
[26:15]    symbol       symbol index within the frame, first P2 symbol is 0
[29:27]    type         1 P2, 2 data, 3 frame closing, 4 DVB-T
[37:30]    frame        frame index, modulo 256
[38]       discont      first symbol on this port after a break on the channel
[39]       MISO         the symbol's configuration bank has ``CFG_MISO`` set
[40]       CSI invalid  the CSI field is not the cell's SNR estimate (3.1)
[41]       split        MISO cell of an Alamouti pair equalized alone and erased
[47:42]    reserved     zero
=========  ===========  ================================================================

The discontinuity flag marks a break in a channel's sequence of symbols on
a port. Each port carries it on every cell of its first symbol after a
break, so that a receiver of either port sees every break whatever kind of
symbol was lost. A break is any of the following:

* a symbol whose job tag carries ``JT_DISC``, which the guard-interval unit
  and the channel estimator set on the first symbol after symbols were lost
  or dropped (a dropped job, a catch-up skip, a restart or a DVB-T frame
  cut);
* a restart of the channel, which can also cut a symbol that has partly
  left (section 3.3);
* on the demapper port only, a symbol other than a P2 whose data cells the
  cell mapper drops because the channel is not locked, the bank is an
  acquisition configuration, the frame lies before the first locked frame
  or the symbol belongs to a DVB-T partial frame (section 3.2.1).

A P2 symbol leaves on the L1 port, a T2 data or frame-closing symbol on the
demapper port, and a DVB-T symbol on both, with its TPS cells on the L1
port. When a flagged symbol does not leave on a port, the flag is held for
the next symbol of that port. A flagged acquisition data symbol of a
bank with ``CFG_LDATA`` zero leaves on no port, so the next P2 symbol
carries its flag on the L1 port and the first data symbol after lock
carries it on the demapper port. Several breaks before the same symbol of a
port, a restart among them, give that symbol one flag. The first
demapper-port symbol after every lock therefore carries the flag.
``EV_DISCONT`` is raised once for every symbol that leaves with the flag on
either port.

The MISO flag is a property of the symbol and is the same on all its cells.
A cell of a MISO symbol that was equalized alone keeps the flag. Both cells
of a pair with seven or more carriers between them are equalized alone,
because the equalizer's queue cannot hold those carriers. Their values are
wrong, and both leave erased, with the split flag, the CSI-invalid flag and
a CSI of zero (section 3.1, equalizer specification, section 3.2). The unpaired last data
cell of a symbol with an odd number of data cells is sent by the first
transmitter alone, so its SISO value is right and it is normally not marked.
It is erased in the same way when seven or more carriers lie between it and
the symbol's last carrier, because the mark is decided before the end of the
symbol is seen, so one correct cell is lost. The pilot patterns of the standard never separate two data cells by
that many carriers.

3.2.1 DVB-T partial frame
~~~~~~~~~~~~~~~~~~~~~~~~~

A ``C_TALIGN`` write that disagrees with the alignment in force ends the DVB-T
frame in progress at the next symbol. Unless that symbol's new position is 0,
the symbols from it up to the next symbol of position 0 form a partial frame.
The partial frame has a frame field of its own (the previous frame's plus 1)
and symbol fields equal to the positions of its symbols, but it is not a
locked frame. Its cells are treated as follows.

* No cell of a partial frame leaves on the demapper port. The partial frame
  starts at a symbol that has not been requested yet, so every one of its
  symbols is dropped whole and no symbol leaves in part.
* The TPS cells of a partial frame leave on the L1 port as in every DVB-T
  symbol, with the frame and symbol fields above. The first of them carries
  the discontinuity flag.
* The dropped symbols are a break on the demapper port (section 3.2), so
  the first symbol that leaves there after them carries the discontinuity
  flag. It is symbol 0 of the next complete frame unless a restart comes
  first.
* Every dropped symbol adds 1 to the count of dropped partial-frame symbols,
  bits [63:56] of the control unit's status word (``C_ST_UNIT`` at 0x13C,
  bits [31:24]), which saturates at 255 and is cleared by a core reset only.

The symbols of the cut frame that were requested before the write leave as
usual, so the demapper port carries no cell of a frame that is not locked. A
locked frame that a second disagreeing write cuts short before its first
carrier reaches the cell mapper is dropped with the partial frames on either
side of it. A write that agrees with the alignment in force drops nothing. A
disagreeing write whose next symbol falls on position 0 drops nothing either,
but the frame in progress has then left only in part, so that symbol, the
first of the next complete frame, carries the discontinuity flag on all its
cells and raises ``EV_DISCONT``. A restart ends the partial frame, and its
symbols still in the pipeline are dropped as every symbol of an older
generation.

3.3 Ordering
------------

Within a channel and port, cells leave in carrier order and symbols in time
order. ``TLAST`` is set on the last cell of each symbol. A channel restart can
cut a symbol that has partly left, which then ends without ``TLAST``. The next
symbol of that channel on the same port carries the discontinuity flag, and
the receiver must drop the open symbol when it sees the flag (bol_cell Cell
Mapper and Output Mux, section 3.6). The two ports are independent. Each
port interleaves the channels cell by cell, round-robin between the channels that have a cell for it, so the order between channels
is free and a test must not rely on it. A held ``TREADY`` on one port stops
the channels' equalization passes one by one as their buffers fill, and never
drops a cell before the channel's ring overruns (architecture section 6.3).

4 Registers and Tables
======================

The register map, the table RAMs with their shapes, and the outcome of every
request that can meet another on one address or resource are given in the
register specification (``registers.rst``). The C header ``sw/bol_regs.h``
gives the same offsets and fields to software, and a test compares it with
the RTL include files.

The address fields of ``paddr`` are listed below.

=========  ==============================================================================
Bits       Field
=========  ==============================================================================
[23:21]    select: 0 to 3 channel, 4 global block, 7 table broadcast (writes only)
[20:17]    table id, 0 for registers
[16:2]     word address
=========  ==============================================================================

4.1 Acquisition configuration
-----------------------------

A T2 channel reports the end of its P1 search with ``EV_P1_FOUND``
(``C_IRQST`` bit 0). In the search only the decoded T2 P1 that ends it sets
the event, and a FEF P1 decoded there sets none. Every decoded P1 from then
to lock of the same acquisition sets it, FEF P1s included. When firmware
reads the event, S1 and S2 are already latched in the control unit's status
word, and a configuration
committed from then on is taken as the acquisition configuration, whether or
not firmware has waited for the table window (``C_ST_STATE[13]``). A commit
that loads while the search still runs is dropped, so firmware clears
``EV_P1_FOUND`` after a host restart before it waits for the event. A
channel whose commit was dropped in this way restarts with ``EV_LOSS`` after
2^23 samples in WAIT_CFG without a load. The rule
is given in full in the bol_ctl Acquisition and Lock Control specification,
section 2.

5 Captures
==========

Two capture RAMs keep what the block measures until firmware reads it over
APB. The impulse-response capture records the output of one CIR job of a
chosen channel. The constellation capture records the equalized cells of one
symbol of a chosen channel with their CSI and carrier index. Both are shared
by all channels, are controlled by the global registers of the register map
(section 2.1) and are read as tables 9 and 10 at select 4. A capture is armed
by writing 1 to ARM, runs from the first word of the job or symbol it takes
(the even job of a MISO pair, section 5.1) to the last one (the last word of
the odd job), and then sets DONE, steps SEQ and raises the done bit of the
captured channel's ``C_IRQST`` (bit 17 or 18) in the cycle after its last word
is written. A one-shot capture then disarms. A continuous capture stays armed
and takes the next job or symbol that matches, and DONE falls when that next
capture starts. The RAM holds a complete capture exactly while DONE is 1.

5.1 Impulse-response capture
----------------------------

The capture watches the transform output bus. An armed capture takes the job
whose first bin carries kind CIR, channel CH, the channel's current
acquisition generation and the label 0 (``JT_K0``). Word n of table 9 holds
the n-th bin of the job in unload order, as ``{Q, I}`` mantissas whose value
is ``m * 2^e`` with the job's block exponent e (architecture section 5.2). The unload starts at the
job's ``JT_BIN0``, so word n is tap ``(JT_BIN0 + n) mod 2^JT_LOG2``. The
channel estimator issues every CIR job with ``JT_BIN0`` 0 and ``JT_NOUT``
``2^JT_LOG2``, so word n is tap n. The
RAM holds 2^(MAX_FFT_LOG2 - 1) words (16,384 in the default build), which is
the largest CIR job of a pilot spacing of 3 or more at ``MAX_FFT``. A larger
job (``CFG_DX`` of 1 at 32K) keeps its first words and sets CUT.
``G_CIR_TAG`` and ``G_CIR_WOFF`` give the frame and symbol index of the data
symbol whose pilots gave the response, the job size, the block exponent and
the window offset of that symbol. In T2 acquisition the job can be that of a
window probe (architecture, section 4.2.1). Its taps are the P2 pilots of the
frame's first P2 symbol, tap n stands for ``n N / (P2DX M)`` samples, and
``G_CIR_TAG`` names that P2 symbol.

A MISO symbol gives a pair of CIR jobs of ``M2 = 2^JT_LOG2`` taps each, the
even pilot class labelled 0 to ``M2 - 1`` and then the odd class labelled
``M2`` to ``2 M2 - 1`` (architecture section 6.5). A capture starts only on
a job whose first label is 0. When the bank of that job has ``CFG_MISO``
set, the capture continues with the next CIR job of the channel and ends
with its last word, so words 0 to ``M2 - 1`` hold the even class and words
``M2`` to ``2 M2 - 1`` the odd class. DONE, SEQ and the interrupt follow the
last word of the odd job, and COUNT is ``2 M2``. ``G_CIR_TAG`` keeps the
exponent of the even job and ``G_CIR_EXP2`` gives that of the odd job, so
tap n of the odd class is word ``M2 + n`` times ``2^G_CIR_EXP2``. A SISO
capture leaves ``G_CIR_EXP2`` at zero. The pair fits the RAM at every FFT
size with a pilot spacing of 3 or more. A restart of the channel between
the two jobs abandons the capture as in the table below.

The rules of a pair capture are listed below.

* ``CFG_MISO`` is read from the configuration bank named in the tag of the
  even job (``JT_BANK``) when its first bin arrives. Both jobs of a pair come
  from one symbol and name the same bank.
* BUSY stays 1 from the first word of the even job to the last word of the
  odd job, the gap between them included, so a byte-0 write in the gap
  abandons the capture (section 5.3). A read of the RAM in the gap is refused.
* In the gap the capture takes the next CIR job of the channel and of the
  generation it started in as the odd job, whatever its label, and no new
  capture starts. The channel estimator sends no other CIR job of the
  channel in that gap.
* The odd job's words follow the even job's words in the RAM, so word
  ``M2 + n`` is tap n of the odd class whenever the even job unloads its
  ``M2`` taps. A pair past the RAM keeps its first words and sets CUT as a
  single job does, and DONE still follows the last word of the odd job.
* ``G_CIR_TAG`` and ``G_CIR_WOFF`` are taken from the even job, so the size
  field of ``G_CIR_TAG`` is ``log2 M2``. ``G_CIR_EXP2`` is cleared when a
  capture starts and takes the odd job's exponent at its first word. A read
  in that cycle returns the value before it. Like the tag, it describes the
  RAM while DONE is 1.
* An odd job alone, as when the capture is armed between the two jobs of a
  pair, carries the label ``M2`` and is not taken. The capture waits for the
  next job labelled 0.

5.2 Constellation capture
-------------------------

The capture watches the equalizer output of every channel, one beat per
carrier of a symbol in carrier order. An armed capture takes the symbol whose
first carrier arrives from channel CH with type TYPE, the channel's current
generation, frame index FRAME when MFRM is set and symbol index SYM when MSYM
is set. It stores the carriers from ``G_CON_K0`` on whose class is data, or
every carrier when ALL is set, in carrier order. Cell n occupies words 2n
(``{Q, I}``, signed Q3.12) and 2n + 1 (carrier index in [31:16], CSI in
[15:0] as the binary16 field of the cell port, section 3.1). The CSI-invalid
and split flags are not captured, so a cell with no noise estimate reads 1.0
(0x3C00) here like a cell at 0 dB. The RAM holds 2^(MAX_FFT_LOG2 - 2) cells (8,192 in the
default build). Later cells of the symbol are dropped and set CUT, and the
capture still ends at the symbol's last carrier. ``G_CON_TAG`` gives the frame
index, symbol index and type of the symbol.

5.3 Outcomes
------------

The outcome of each request on a capture is listed below. Each capture is
independent of the other.

=============================================  ================================================
Request                                        Outcome
=============================================  ================================================
ARM written 1 while armed and not BUSY, or     armed; DONE and the RAM keep the last capture
while idle                                     until the next capture starts
Byte 0 of the control register written while   the capture is abandoned and DONE stays 0;
BUSY                                           ARM as written re-arms or disarms
Byte 0 of ``G_CIR_CTRL`` written in the cycle  the write wins and that job is not taken
the first bin of a job is on the unload bus
Byte 0 of ``G_CON_CTRL`` written in the cycle  the write wins and that symbol is not taken;
the first carrier of a symbol is on the        BUSY would be set from the cycle after the
equalizer bus (t) or in the next cycle (t+1)   decision at t+1
Bytes 1 to 3 of ``G_CON_CTRL`` written         a write up to cycle t applies to that symbol,
                                               a later one to the next capture
``G_CON_K0`` written                           a write up to cycle t applies to that symbol,
                                               a later one to the next capture; a running
                                               capture keeps the K0 it started with
Captured channel restarts while a capture      the capture is abandoned and stays armed, no
runs (its generation changes), the gap of a    done bit, COUNT holds the words stored
MISO pair included                             (``M2`` after the even job of a pair)
RUN written 0 while a capture of that channel  no effect on the capture; a job or symbol
runs                                           already on its bus completes and the capture
                                               ends normally, and one that never reaches its
                                               last word (for a MISO pair, the last word of
                                               its odd job) keeps the capture BUSY until a
                                               byte-0 write or the channel's next restart
Read with DONE 1 and the word below COUNT      the word; ``pready`` in the third access cycle
(table 9) or twice COUNT (table 10)
Read while a capture runs, before the first    ``pslverr``, ``prdata`` zero, the capture is
capture, after an abandoned one or past the    not affected
stored words
Read whose first access cycle carries the      ``pslverr``
first word of a new capture
Status, tag or offset read in the cycle a      the values before that cycle's update (the old
capture starts or ends                         tag, COUNT, DONE and SEQ); OVW set by a start
                                               in that cycle shows in the next status read
Status read and a capture start in one cycle   OVW stays set
Write to a capture table, or an access at a    ``pslverr``
channel or broadcast select
Done bit set and cleared in one cycle          the done bit stays set
=============================================  ================================================

BUSY reads 1 from the cycle after a capture starts until the cycle in which
DONE reads 1, so a capture that ends with its last word never shows BUSY,
DONE and ARMED all at 0. BUSY at 0 with DONE at 0 after a running capture
therefore means that the capture was abandoned. The last cycle in which BUSY
reads 1 is the one in which the last word is written, after the decision on
that word. A byte-0 write or a restart of the channel in that cycle does not
abandon the capture, which ends with DONE.

In continuous mode firmware reads ``G_CIR_STAT`` or ``G_CON_STAT`` before and
after reading the words. OVW at 0 with DONE set in the second read shows that
every word belongs to the capture seen by the first read. SEQ alone does not
show it, because it wraps after 256 captures.

The constellation capture registers the equalizer beat of the selected
channel in cycle t and decides in cycle t+1, one cycle later than the CIR
capture decides on its unload beat. The rows above give both cycles.

6 Resets
========

A reset of one ADC domain alone flushes that channel's FIFO. The core domain
takes it on its own clock edges. It pops no sample from the third core
rising edge after the reset asserts (the fourth if the first synchronizer
flop resolves late) until it has ended and the ADC side has restarted.
Every such reset, however short, is reported as a loss of signal and is
followed by re-acquisition (bol_adc ADC Front End, section 2.1). The ADC side stops writing two or
three ADC edges after the core side has taken the reset, and the samples it
wrote or dropped until then are discarded by the flush. The drop count of the FIFO is kept on both sides
by an ADC reset, so every drop made before the ADC side stops is in
``EV_FIFO_OVF``, at the third or fourth core rising edge after its ADC edge
as at any other time, and no false drop is added. Any other sample that
arrives while either domain is in reset is discarded and is not a drop. The
core-side overflow count, the events already crossed and the tuner gain word,
DC, IQ and AGC state of the channel are kept by an ADC reset, and crossed
events are still raised while it lasts. A core reset clears the drop count on
both sides of the FIFO together, together with the event counters. The registers that each reset clears
in ``bol_adc`` are listed below.

======================================  ===========  ===========
State                                   ADC reset    Core reset
======================================  ===========  ===========
FIFO contents                           discarded    cleared
FIFO pointers                           kept         cleared
drop count, ADC side and core side      kept         cleared
pending overflow events                 kept         cleared
overflow count ``adc_stat[63:54]``      kept         cleared
tuner gain word                         kept         512
AGC blocks                              kept         cleared
DC and IQ estimates and gear            kept         cleared
half-band buffer                        kept         cleared
======================================  ===========  ===========

A core reset alone resets every register and the whole datapath. ``pready``
and both ``TVALID`` outputs stay low while it lasts, and the ADC FIFOs discard
samples until the core domain is out of reset. Every register returns to its
reset value, so firmware must reload tables and registers after a core reset
because table RAM contents are not guaranteed. Both captures return to idle
with DONE 0, so a capture RAM is not read again before a new capture has
written it.
