==========================
bol_csr Register Block
==========================

1 Function
==========

``bol_csr`` is the APB4 slave of the block. It holds the global registers, and
for each channel the pending frame configuration, two active configuration
banks, the control registers, the status and event counters and the interrupt
status. It drives the table bus to the table RAMs of the channels, and it holds
the impulse-response and constellation captures. The
register map, the table shapes and the outcome of concurrent requests are
given in the register map document.

The unit is split into ``bol_csr`` (APB transfer, address decode, global
registers, table bus, interrupt output), one ``bol_csr_chan`` per channel
(register storage, banks, counters and interrupt status), ``bol_csr_cap_cir``
(impulse-response capture and its RAM) and ``bol_csr_cap_con`` (constellation
capture and its RAM).

2 Ports
=======

The ports are listed below. Vectors over channels place channel c at
``[c*W +: W]``.

+------------------------------+--------+---------------------+--------------------------------------------+
| Port                         | Dir    | Width               | Meaning                                    |
+==============================+========+=====================+============================================+
| ``psel`` ... ``pprot``       | in     | APB4                | slave inputs, ``paddr`` 24 bits            |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``prdata``, ``pready``,      | out    | 32, 1, 1            | registered response                        |
| ``pslverr``                  |        |                     |                                            |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``csr_cfg``                  | out    | NCH x 2 x 384       | bank 0 then bank 1 of each channel         |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``csr_cfg_cur``              | out    | NCH                 | current bank                               |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``csr_ctl``                  | out    | NCH x 1,024         | control vector                             |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``csr_restart``              | out    | NCH                 | one-cycle pulse from ``C_CTRL[1]``         |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``csr_cfg_loaded``           | out    | NCH                 | one-cycle pulse after a bank load          |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``csr_drained``              | out    | NCH                 | no symbol of the channel between the FFT   |
|                              |        |                     | and the cell mapper (section 3.2)          |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``gi_frame_start``           | in     | NCH                 | frame start pulse                          |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``ctl_acq``                  | in     | NCH                 | channel in acquisition                     |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``ctl_cfg_wait``             | in     | NCH                 | channel waits for its acquisition          |
|                              |        |                     | configuration                              |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``cell_frame_done``,         | in     | NCH, NCH            | frame has left the cell mapper, its bank   |
| ``cell_frame_done_bank``     |        |                     |                                            |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``dat_room``                 | in     | NCH                 | channel estimator room, after a restart    |
|                              |        |                     | high only with every slot free             |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``ce_valid``, ``ce_beat``,   | in     | NCH, NCH, NCH       | channel estimator output valid, beat       |
| ``ce_last``                  |        |                     | (valid and ready) and last carrier         |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``tbl_req``                  | out    | NCH                 | table request per channel                  |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``tbl_we`` ... ``tbl_wdata`` | out    | 1, 4, 15, 32        | table request fields, shared               |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``tbl_ack``, ``tbl_rdata``   | in     | NCH, NCH x 32       | acknowledge and read data                  |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``ch_ev``                    | in     | NCH x 16            | event pulses                               |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``ch_stat``                  | in     | NCH x 8 x 64        | unit status words                          |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``fft_ev_deadline``,         | in     | 1, 2                | FFT deadline event and its channel         |
| ``fft_ev_ch``                |        |                     |                                            |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``fft_stat``                 | in     | 64                  | FFT status                                 |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``irq``                      | out    | 1                   | level interrupt                            |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``fo_valid`` ... ``fo_tag``  | in     | transform output    | unload bus, for the CIR capture            |
|                              |        | bus                 |                                            |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``eq_beat``, ``eq_re`` ...   | in     | NCH x equalizer     | equalizer outputs of every channel, a beat |
| ``eq_tag``                   |        | output              | is ``eq_valid`` and ``eq_ready``           |
+------------------------------+--------+---------------------+--------------------------------------------+
| ``ctl_gen``                  | in     | NCH x 2             | acquisition generation of each channel,    |
|                              |        |                     | for the captures and the bank release      |
+------------------------------+--------+---------------------+--------------------------------------------+

3 Operation
===========

3.1 APB transfer
----------------

A three-state machine (idle, table wait, response) serves one transfer at a
time, as APB allows. In the first cycle of the access phase the address is
decoded, the legality of the access is decided, the read data is selected and
registered, and an accepted register write is performed. ``pready`` is
registered and high in the second cycle, with ``pslverr`` and ``prdata``. The
read multiplexer therefore has one full cycle from ``paddr``, which the APB
setup phase already holds stable.

The decoder takes the first access-phase cycle as the start of a transfer, so
a master that holds an access phase across a core reset is served in the
first cycle after the reset.

3.2 Configuration banks
-----------------------

A bank load copies the 384-bit pending vector into the free bank in one cycle.
The load needs an outstanding commit, and pending writes are refused while a
commit is outstanding, so a load never meets a pending write. The bank
release rule is described in the register map document. It never frees a bank
early, and it may keep a bank busy for up to one more frame than necessary
when the older bank's last frame left before the switch.

Each channel counts the symbols whose last carrier has left the channel
estimator (``ce_beat`` with ``ce_last``) but not yet entered the cell mapper
(``eq_beat`` with ``eq_last``). The counter is three bits wide and never
decrements below zero. The channel is drained when this count is zero,
``ce_valid`` is low and ``dat_room`` is high. A flag set by a change of
``ctl_gen`` or a rising edge of ``ctl_acq`` and cleared when ``ctl_cfg_wait``
rises marks the time after a restart in which no new symbol exists. While it
is set, or while ``ctl_cfg_wait`` is high, a drained channel frees its
non-current bank. The drain adds a three-bit counter and two flags per
channel. The drained condition also leaves the unit as ``csr_drained``, which
``bol_ctl`` waits for before it leaves RESTART.

3.3 Table bus
-------------

A table access is checked in the first access cycle (id, size, ``pstrb``,
running channels, their Wiener banks and their acquisition window, and for
``TBL_CPL`` whether the bank that the address names is free with no commit
outstanding) and then
raises ``tbl_req`` for the
addressed channel, or for every channel on a broadcast write. Each channel's
request falls in the cycle after its acknowledge, and the transfer ends when no
request remains. A wait counter withdraws every remaining request after 64
request cycles and ends the transfer with ``pslverr``. The channels that did
not answer count the timeout and set ``C_IRQST[16]``.

Each channel opens its acquisition window while ``ctl_cfg_wait`` is high, no
commit is outstanding, no bank has loaded since two cycles before
``ctl_cfg_wait`` rose and the channel is drained. This is the definition of
``C_ST_STATE[13]`` in the register map. A flag set by a load, by the load pulse
or by that pulse one cycle late, and cleared while ``ctl_cfg_wait`` is low,
covers both the loads that reach the control unit in its first P1_OFFSET
cycle and the two cycles in which it has not yet left WAIT_CFG after the
load.

3.4 Captures
------------

The CIR capture compares each beat of the unload bus with its channel, kind
and generation and registers the word and its address, which are written to
the RAM in the next cycle. A capture starts only on a first bin whose tag
carries the label 0. At that bin the capture takes ``CFG_MISO`` of the bank
named in the tag from a two-bit vector per channel that ``bol_csr`` taps from
the banks. A MISO capture sets a pair flag at the last word of the even job
instead of ending, takes the next CIR job of the channel and generation as
the odd job, loads ``G_CIR_EXP2`` from its first beat, stores its words
after the even ones and ends at its last word. While the pair flag is set
no new capture starts. The constellation capture first registers the beat
of the selected channel through an AND-OR mux, then decides, registers and
writes in the same way. Because the channel select of the mux changes with a
byte-0 write, a byte-0 write registered in the cycle of the beat cancels the
start in the decision cycle as well, and ``G_CON_K0`` is copied at the start
so that a later write waits for the next capture. Each capture has an
overwritten flag, set by every start and cleared by a read of its status
register in the first access cycle, with the start winning in one cycle. The capture RAM has one port. Writes take it whenever
they come, and a read is only allowed while DONE is 1, when no write can
come, so the two never meet. The done pulse is registered and reaches the
channel's interrupt status with the last write.

A capture read is decided in the first access cycle and reads the RAM in that
cycle. ``prdata`` is registered from the RAM output in the second cycle and
``pready`` is high in the third.

3.5 Pipeline and timing
-----------------------

Every output is registered except the configuration and control vectors,
which come straight from flops. The longest paths are the read multiplexer
(``paddr`` to ``prdata``, about 100 words per channel and a channel select),
the legality check (a byte merge and a range compare) and the 16 event
counters of each channel (16-bit increment with saturation). Synthesis has
not been run on the unit.

4 Fixed Point
=============

The unit carries no arithmetic on signal values. Its only counters are the
16-bit saturating event and timeout counters, listed below.

=====================  ======  ========  ===========  ======================  ==============
Point                  Width   Rounding  Saturation   Contribution            Measured by
=====================  ======  ========  ===========  ======================  ==============
Event counters         16      none      at 0xFFFF    exact below saturation  ``csr_regs``
Table timeout counter  16      none      at 0xFFFF    exact below saturation  not measured
=====================  ======  ========  ===========  ======================  ==============

5 Verification
==============

The bound checker ``dv/checkers/csr_chk.sv`` asserts that ``pready`` is high
only in an access phase and for one cycle, that ``pslverr`` comes only with
``pready``, that ``pready`` is low in reset, that a table request holds its
fields until acknowledged or withdrawn and falls after its acknowledge, that a
bank never changes while it is current or busy, that the current bank changes
only at a frame start or in acquisition with a commit, and that no pending
write is performed with a commit outstanding. It also asserts that the
non-current bank is freed only after a frame-done pulse or in a drained
cycle, and that the acquisition window is open only while the channel is
drained and no commit is outstanding. For each capture it asserts that
a read and a write never take the RAM port in one cycle, that no word is
written while DONE is set, that BUSY and DONE are never set together and that
DONE rises only after the last write. For the CIR capture it also asserts
that a capture starts only on the label 0 and never while the pair flag is
set, that the pair flag is set only in a running MISO capture, that a MISO
capture ends only from the odd job, that ``G_CIR_EXP2`` is zero after a SISO
start and that COUNT never exceeds the RAM.

The tests are listed below. All run the same testbench ``tb_csr.sv``, whose
expected register masks are built from the field definitions of the include
file and whose table owners are models with programmable acknowledge delay.
The captures are checked against a model in the testbench, written from the
register and interface specifications, that decides from the stimulus which
job or symbol each capture takes and which words it stores.

==================  ==========================================================  ====================
Test                Content                                                     Result
==================  ==========================================================  ====================
``csr_regs``        reset value of every register, access type and byte         26,553 checks,
                    strobes of every register, control vector mirror, restart   0 errors
                    pulse, every ``pslverr`` case, P2 count and frame length
                    limits, bank load at a frame start, write in the load
                    cycle, no free bank, release, release in acquisition only
                    once the estimator, equalizer and cell mapper input have
                    drained, load at once in acquisition, a commit made while
                    stopped followed by the window commit, a restart that
                    keeps ``ctl_acq`` high followed by a second acquisition,
                    table reads and writes with random owner delay, broadcast,
                    acknowledge in the last allowed cycle and one cycle later,
                    silent owner, running-channel rules, the acquisition
                    window (open, every Wiener bank in it, ``C_COMMIT``
                    written 0, closed by a commit that loads at once, closed
                    after the load, held closed while older symbols remain,
                    a commit outstanding when the wait begins and its late
                    load with a table write in that cycle, a load one, two
                    and three cycles before the wait begins), interrupts,
                    every interrupt source alone with ``irq`` timing, event
                    counters with saturation, both captures (channel, kind,
                    type, generation, frame and symbol selection, first
                    carrier, every carrier or data cells only, one-shot and
                    continuous, preempted and gapped jobs with random
                    ``JT_BIN0``, MISO pairs with a job of the other channel
                    between the two, status, RAM and ``G_CIR_EXP2`` read
                    between them, arming, a byte-0 write and a restart
                    between the two jobs, a restart in the odd job, an odd
                    job alone, ``G_CIR_EXP2`` read in the cycle of the odd
                    job's first bin and after a SISO capture, a pair that
                    fills the RAM and one past it, read while running and in
                    the cycle a capture starts, restart and disarm in a
                    capture, a job or symbol past the RAM, byte-0 writes one
                    cycle before, in and one cycle after the first carrier, a
                    K0 write while a capture runs, 256 captures between two
                    status reads with the overwritten bit, and in every
                    cycle BUSY falling only with DONE set or after a control
                    write or a restart), continual-pilot lists (past the
                    end, the current bank refused and the free bank written
                    and read back, stopped and running), core reset during a
                    table wait with an access in the first cycle after it
``csr_regs_vl``     the same under Verilator (seed 2)                           26,620 checks,
                                                                                0 errors
``csr_regs_rinit``  the same from a random initial state of ``bol_csr``         26,553 checks,
                    (seed 3)                                                    0 errors
``csr_header``      ``sw/bol_regs.h`` against ``bol_regs.vh`` and the table,    248 names,
                    event and field names of ``bol_defs.vh``, overlapping       0 mismatches
                    fields, and every configuration width against the largest
                    value of section 3.1 of the register map
==================  ==========================================================  ====================

The following are not covered: ``NCH`` other than 2 in simulation (lint only
at 1 and 4), ``MAX_FFT_LOG2`` other than 15 in simulation, the captures at
the top level, the drain at the top level (no test yet holds the cell port
across a loss of lock or throttles the equalizer), and line and branch
coverage figures, which have not been collected.
