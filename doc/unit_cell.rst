===================================
bol_cell Cell Mapper and Output Mux
===================================

1 Function
==========

``bol_cell`` takes the equalized carriers of one channel, one beat per carrier
in carrier order, classifies each carrier with its own ``bol_cell_class``
instance, and passes on only data cells with their tags. P2 cells and the TPS
cells of DVB-T symbols go to the L1 port, every other data cell to the
demapper port. ``bol_cell_mux`` interleaves the cell streams of all channels
onto the two AXI4-Stream ports.

2 Ports
=======

The ports of ``bol_cell`` are listed below.

==========================  ======  ============  ================================================
Port                        Dir     Width         Meaning
==========================  ======  ============  ================================================
``cfg_banks``               in      2 x 384       configuration banks, bank 0 in the low half
``ctl_restart``             in      1             channel restart
``ctl_gen``                 in      2             current generation of the channel
``ctl_out_en``              in      1             data cells enabled, taken at a symbol's first
                                                  carrier
``gi_part_start``           in      1             pulse, a DVB-T partial frame started
``gi_part_frm``             in      8             frame counter of ``bol_gi``, the number of
                                                  that partial frame at the pulse
``tbl_*``                   in/out                table bus, answered by the classifier for
                                                  ``TBL_CFLAG`` and ``TBL_CPL``
``eq_*``                    in      stream        carrier beats with ``eq_tag`` (``JT_*``)
``co_valid``, ``co_ready``  out/in  1, 1          cell stream to the mux
``co_data``                 out     48            ``{csi, q, i}`` at ``OUT_*``
``co_user``                 out     48            tags at ``OU_*``
``co_last``                 out     1             last cell of the symbol on its port
``co_l1``                   out     1             cell for the L1 port
``cell_frame_done``         out     1             pulse, a frame has left
``cell_frame_done_bank``    out     1             bank of that frame
``cell_ev_discont``         out     1             pulse, a symbol with the discontinuity flag
``cell_part_drop``          out     1             pulse, a symbol of a partial frame dropped
==========================  ======  ============  ================================================

3 Operation
===========

3.1 Pipeline
------------

An accepted beat enters the classifier and a two-stage delay that matches its
latency. At the classifier output a cell is kept when its class is
``CLS_DATA``, or ``CLS_TPS`` in a DVB-T symbol. It goes to the L1 port when
the symbol is a P2 symbol or the cell is a TPS cell. A cell for the demapper
port is dropped when ``ctl_out_en`` was low at the symbol's first carrier, so
a symbol leaves whole or not at all. It is also dropped when its frame lies
before the first locked frame. Lock is declared at the start of that frame,
when ``gi_part_frm`` already holds its number, so the unit takes the number
when ``ctl_out_en`` rises. Until the first carrier of a symbol whose frame
number ``f`` has ``(f - n) mod 256`` below 128, ``n`` being that number, the
symbols of earlier frames still in the pipeline are dropped whatever their
bank. A full configuration committed during acquisition is already in the
bank of those symbols, which in DVB-T carry the running count. A symbol whose
first carrier is at the classifier output in the cycle in which
``ctl_out_en`` rises is compared with the number on ``gi_part_frm`` in that
cycle. Each port has its own cell index, which starts at 0 in every symbol.

The tags are the cell index, the symbol index, the symbol type, the frame
index, the discontinuity flag of the port (section 3.8), the MISO flag of the
symbol's bank, and the split flag that the equalizer gives a cell of an
Alamouti pair it equalized alone (``eq_split``, placed in bit 41). Bit 40 and
bits 47 to 42 are zero.

The classifier holds the carrier flag table and the two continual-pilot lists
(architecture, section 8.3). It walks the list of the symbol's bank, named by
``JT_BANK``, with a pointer that advances when the beat's label reaches the
entry. Entry 0 is read in the cycle in which the first beat of the symbol
enters the classifier, so it is at the RAM output when that beat is
classified one cycle later. The entry of the last beat of a symbol was read
a cycle earlier still, so a symbol that follows the one before with no idle
cycle is classified from its own entry 0, and a continual pilot at carrier 0
is found. The two lists are separate RAMs, so a write to the list of the free
bank never meets the walk. A list write is taken in its first request cycle
in every copy, and this copy acknowledges it one cycle later. A list read is
answered from the RAM of the bank that the address names.

Each list has a written bit, cleared by reset and set by a write of its
entry 0. A list whose bit is clear reads as empty, so a bank whose list was
never written since reset has no continual pilots. Continual pilots are
marked in DVB-T symbols and in T2 data symbols of a bank with a non-zero
``CFG_LDATA``. The data-type windows of a T2 acquisition bank have none,
because the pilot pattern is not known before L1.

A MISO symbol is classified with the same rules as a SISO symbol of its bank
(architecture, section 11.9). The second transmitter changes the sign of
some pilots but not their positions, so the MISO carrier maps of P2, data and
frame-closing symbols are those of ``CFG_P2DX`` and ``Dx`` in the bank. Firmware
sets ``CFG_P2DX`` to the MISO P2 spacing. Every cell of a MISO symbol carries the
MISO flag, including a cell that the equalizer had no partner for, and
the cells of a MISO P2 symbol go to the L1 port.

3.2 Last cell
-------------

The last data cell of a symbol is rarely the last carrier, so each port keeps
its newest cell in a one-cell hold (``bol_cell_hold``). The held cell is
written out when the next cell of the same port arrives (``TLAST`` low), or
when the symbol's last carrier or the next symbol's first carrier shows that
nothing of its symbol can follow (``TLAST`` high). A restart empties the hold
(section 3.6).

3.3 Output FIFO and ready
-------------------------

Both holds can release a cell in the same cycle, so the eight-entry output
FIFO takes two writes a cycle. ``eq_ready`` is high when the FIFO count plus
every beat in the delay and every held cell is below eight. Each of these
becomes at most one FIFO entry, so the FIFO never overflows and no cell is
lost. With the output ready the unit takes one beat every cycle.

3.4 Frame completion
--------------------

``cell_frame_done`` pulses with the bank when the last carrier of symbol
``N_P2 + L_data - 1`` of the frame's bank leaves the classifier, or when the
first carrier of a symbol of another frame arrives while the previous frame is
still open. A restart closes the open frame without a pulse.

3.5 Output mux
--------------

Each port of ``bol_cell_mux`` is a ``bol_cell_mux_port``: a round-robin
arbiter over the channels with a beat for that port, searching from the
channel after the last one served, and a registered output stage that loads
when empty or accepted. A channel with a beat waits for at most ``NCH - 1``
cells of other channels on its port. ``TID`` is the channel index. A channel
whose head cell is for a stalled port holds its later cells behind it, which
keeps the order within the channel.

3.6 Restart
-----------

A restart ends the generation of the channel, and no cell of an older
generation leaves ``bol_cell`` from the cycle of ``ctl_restart`` on. The unit
discards every cell of that generation that it holds, as listed below.

=======================  =====================================================
Stage                    Action at the restart
=======================  =====================================================
input                    a beat whose ``JT_GEN`` differs from ``ctl_gen`` is
                         accepted in the cycle it is offered and dropped,
                         whatever the state of the FIFO
classifier and delay     the beats in flight are dropped at the classifier
                         output, and the classifier keeps its own valid in
                         step with the delay
holds                    both held cells are dropped, with no write
output FIFO              emptied, and ``co_valid`` is low in the restart
                         cycle
frame completion         the open frame is closed without a pulse
=======================  =====================================================

Old beats are accepted without regard to the FIFO, so the symbols that
``bol_chest`` releases at the restart (architecture, section 6.2) leave the
data delay and the equalizer even while the output ports are stalled, and
the new generation never waits behind them. ``co_valid`` can fall without a
transfer at a restart. This is allowed on ``co_*`` only, which is internal to
the block.

A symbol that was partly delivered when the restart came ends without
``TLAST`` on its port. The restart sets the discontinuity flag of both ports
(section 3.8), so the next symbol on that port carries it, which tells the
downstream unit to drop the open symbol.

A cell already loaded into the output register of ``bol_cell_mux`` stays
offered until it is accepted, as AXI4-Stream requires. It is the only cell of
an older generation that can leave after the restart, and there is at most
one on each port.

3.7 DVB-T partial frame
-----------------------

A ``C_TALIGN`` write that disagrees with the running alignment makes
``bol_gi`` start a partial frame, which is not locked (guard-interval unit
specification, section 4.5). Its cells leave as the interface specification
gives in section 3.2.1. The unit keeps a range of partial frame numbers,
``lo`` to ``hi``. The first ``gi_part_start`` pulse opens the range at
``gi_part_frm``, and a pulse while it is open moves ``hi`` to the new number,
because two partial frames in a row end each other. The pulse comes from the
window request, long before the first carrier of its frame reaches the unit.

A DVB-T symbol whose frame number ``f`` lies in the range, that is
``(f - lo) mod 256 <= (hi - lo) mod 256``, is a partial-frame symbol. Its
output enable is forced low at its first carrier, so its data cells are
dropped whole, while its TPS cells go to the L1 port as usual. At that first
carrier ``cell_part_drop`` pulses once, and the dropped symbol sets the
demapper-port flag of section 3.8. The range closes at the first
carrier of a symbol whose ``(f - hi) mod 256`` lies between 1 and 127, that
is a later frame. Symbols of earlier frames still in the pipeline lie at 128
or more and leave as before. A restart closes the range.
A frame number names a partial frame only while fewer than 128 frames pass
between its start pulse and its last carrier, which the pipeline meets by far
(it holds at most a few symbols).

3.8 Discontinuity flag
----------------------

The flag follows the rule of the interface specification (section 3.2).
Each port has a pending bit, and the unit decides both at the first carrier
of every symbol at the classifier output. A port's cells of that symbol
carry the flag when the port's bit is set or the job tag carries
``JT_DISC``, and the decision holds for the whole symbol. P2 and DVB-T
symbols are L1-port symbols, because every DVB-T carrier map has TPS cells.
Every symbol other than a P2, DVB-T symbols included, is a demapper-port
symbol. Its output enable is high when section 3.1 keeps its data cells,
that is when ``ctl_out_en`` was high at its first carrier, its bank has a
non-zero ``CFG_LDATA``, its frame is not before the first locked frame and
it is not a partial-frame symbol (section 3.7). The bits change at the
first carrier as listed below.

=============  ==========================================  =====================================
Bit            Set                                         Cleared
=============  ==========================================  =====================================
L1 port        ``JT_DISC`` on a T2 data or closing symbol  a P2 or DVB-T symbol starts
Demapper port  ``JT_DISC`` on a P2 symbol, or a            a demapper-port symbol starts with
               demapper-port symbol with its output        its output enable high
               enable low
=============  ==========================================  =====================================

A restart sets both bits, and a core reset clears them, because the first
job after a core reset already carries ``JT_DISC``. ``cell_ev_discont``
pulses in the cycle after the first carrier of a symbol that carries the
flag on a port it leaves on.

A DVB-T symbol therefore clears both bits when its output enable is high,
and the symbols of a frame before the first locked frame that reach the unit
after ``ctl_out_en`` rose set the demapper-port bit, so the first data
symbol after every lock carries the flag.

4 Fixed Point
=============

The unit passes the equalizer's values through unchanged. It has no
quantization point, as listed below.

==============  ======  ========  ===========  =============  ==============
Point           Width   Rounding  Saturation   Contribution   Measured by
==============  ======  ========  ===========  =============  ==============
Cell, CSI       48      none      none         none (copy)    ``cell_t2``
==============  ======  ========  ===========  =============  ==============

5 Verification
==============

The bound checker ``dv/checkers/cell_chk.sv`` asserts that the classifier
answers every beat after two cycles with the class and label carried by the
stream (``eq_cls``, ``eq_k``), that the FIFO stays within its depth, that
``co_*`` and both AXI4-Stream ports hold their payload while not accepted
(``co_*`` except at a restart), that both ports are quiet in reset, and that
``TID`` is a valid channel. ``a_no_partial_cell`` asserts that no demapper-port cell of a DVB-T symbol
leaves with the frame number of an announced partial frame, a number being
struck off once a cell of the frame 128 numbers later leaves.
``a_no_old_cell`` asserts that every cell offered
on ``co_*`` is matched by a data or TPS beat (by ``eq_cls``) of the current
generation taken since the last restart, which no cell of an older
generation can satisfy before the new generation has delivered as many data
beats. ``a_disc_l1`` and ``a_disc_data`` assert the rule of section 3.8 on
every cell that passes to a port. The checker owes a port the flag from a
flagged symbol or a restart, and owes it to the demapper port also from a
symbol other than a P2 that put no cell there, until a symbol puts cells on
that port, and those cells must carry the flag exactly while it is owed. It
reports, without stalling, a symbol whose count of ``CLS_DATA`` carriers
differs from ``CFG_CDATA``, ``CFG_CFC`` or ``CFG_CP2`` of its bank when that
count is not zero.

The expected cells come from ``gen_cell.py``, which classifies every carrier
from the project's table set with the pattern rules written independently of
the classifier and sets the discontinuity flags by the rule of section 3.8.
The stream of every ``tb_cell`` test follows a restart, so the first symbol
on each port carries the flag. The tests are listed below.

====================  =============================================================  ======================
Test                  Content                                                        Result
====================  =============================================================  ======================
``cell_t2``           1K T2, two banks with different pilot patterns, P2, data and   15,354 beats, 7,805
                      closing symbols, reserved tones, ``ctl_out_en`` low for some   cells, 3,964 L1 cells,
                      symbols, a frame ended by the next frame, random input gaps    4 frame ends, exact
                      and output backpressure, reset in mid-traffic with the stream
                      starting in the first cycle after it, a restart in the
                      middle of a symbol with the output held and the FIFO full
                      (no old cell leaves, 200 old beats taken one a cycle),
                      carrier flag table written and read back, the split flag
                      set on every data cell with ``k mod 11 = 5``
``cell_dvbt``         2K DVB-T with TPS cells to the L1 port, MISO flag, same        23,870 beats, 18,142
                      pacing and restart                                             cells, 218 L1 cells,
                                                                                     3 frame ends, exact
cell_dvbt_part        2K DVB-T, twelve frames: a locked frame cut by a write, a      83,545 beats, 48,380
                      partial frame, two partial frames in a row, a locked frame     cells, 760 L1 cells,
                      of one symbol between two partial frames announced before      12 frame ends, 16
                      its cells, a frame after the range closed with a symbol        symbols dropped, exact
                      held by ``ctl_out_en``; data cells, L1 cells, flags, drop
                      pulses and discontinuity pulses against ``gen_cell.py``
cell_dvbt_lock        2K DVB-T with the full configuration in the bank from the      28,985 beats, 16,625
                      start: three symbols of the running count in frame 1 pass      cells, 260 L1 cells,
                      the unit after ``ctl_out_en`` rose with the frame counter at   exact
                      2, then frames 2 and 3; no data cell of frame 1 leaves, its
                      TPS cells do, and of frame 2 only symbol 0 carries the
                      demapper-port flag
cell_dvbt_lock_edge   ``cell_dvbt_lock`` with ``ctl_out_en`` rising in the cycle     28,985 beats, 16,625
                      in which the first carrier of symbol 13 of frame 1 is at the   cells, 1 rise at a
                      classifier output                                              first carrier, exact
``cell_t2_vl``        ``cell_t2`` under Verilator (seed 3)                           exact
cell_t2_cp_low        ``cell_t2`` with continual pilots also at carriers 0, 1 and 2  15,354 beats, 7,791
                      of every list, one beat a cycle with no output stalls, so      cells, 19 boundaries
                      that symbols follow each other with no idle cycle, and the     back to back, exact
                      classes after the core reset are checked with the lists
                      empty until they are written again
cell_dvbt_cp_low      the same in 2K DVB-T                                           23,870 beats, 18,118
                                                                                     cells, 14 boundaries
                                                                                     back to back, exact
cell_disc             1K T2, an acquisition bank (``CFG_LDATA`` zero) and a full     59,710 beats, 31,437
                      bank, sixteen frames: two flagged acquisition data symbols     cells, 8,992 L1 cells,
                      in a row and then a P2, which must carry the flag on the L1    18 frame ends, 16
                      port, a flagged data symbol, a flagged P2, an unflagged data   discontinuity pulses,
                      symbol dropped by ``ctl_out_en``, two flagged data symbols in  exact
                      a row, restarts between two symbols with a flag pending
                      and without, and a lock whose ``ctl_out_en`` rises at symbol
                      1 of frame 14 with the frame counter at 15, so the symbols
                      of frame 14 leave no data cell and symbol 1 of frame 15 alone
                      carries the flag; cells, flags and discontinuity pulses
                      against ``gen_cell.py``
``cell_mux``          three channels, runs of cells for either port, random valid    longest wait 2 cells
                      and ready, each port stalled alone, reset in mid-traffic,      (bound 2), order and
                      order, ``TID``, ``TLAST`` and round-robin bound per port       tags exact
``cell_mux_vl``       ``cell_mux`` under Verilator (seed 2)                          longest wait 2 cells
====================  =============================================================  ======================

The figures are those of ``make test TEST='cell_*'``.

Not covered: ``bol_cell`` behind ``bol_cell_mux`` in one testbench, so the
cell left in the mux output register at a restart is not exercised in a unit
test, and line and branch coverage figures, which have not been collected.
No top-level test drops the only P2 of a frame, so the flag held for the L1
port past a symbol that leaves on no port is exercised in ``cell_disc``
only.
