==============================
Bolero-DEMOD Register Map
==============================

1 Address Space
===============

The register block is an APB4 slave on the core clock with a 24-bit byte
address. The address is split as listed below. Bits 1 and 0 are ignored, byte
lanes are selected by ``pstrb``, and ``pprot`` is not checked.

==========  ===========  =====================================================
Bits        Field        Meaning
==========  ===========  =====================================================
23:21       select       0 to 3 channel, 4 global, 7 table broadcast (write only)
20:17       table        0 registers, 1 to 15 table id
16:2        word         register word or table word
==========  ===========  =====================================================

The capture RAMs (table ids 9 and 10) belong to the global block and are
read at select 4. The other tables are reached at a channel select or by
broadcast.

A register access completes in the second cycle of the access phase
(``pready`` is high in that cycle and low in the first). A table access holds
``pready`` low until every addressed channel has acknowledged it. An accepted
capture read completes in the third cycle of the access phase. A refused
capture access ends with ``pslverr`` in the second cycle, as a refused
register access does. While the core domain is in reset ``pready`` is low.

An access ends with ``pslverr`` and changes nothing in any of these cases:

* an unmapped address, including any select of 5 or 6 and a channel select at
  or above ``NCH``;
* a write to a read-only register;
* a broadcast read, or a broadcast with table id 0;
* a write to a pending configuration register while a commit is outstanding;
* a written field value outside its legal range (section 3.2);
* a table write with ``pstrb`` other than 4'hF;
* a table access refused by section 5.2, or one that waits longer than
  ``TBL_WAIT_MAX`` (64) request cycles;
* a capture table access other than a read at select 4, or a capture read
  refused by section 5.3.

A refused read returns zero. The software header ``sw/bol_regs.h`` carries
every offset, field, table id and address macro of this map, and the test
``csr_header`` checks it against the include files.

2 Global Registers
==================

The global block is at select 4, table 0. Its registers are listed below.

==========  ==============  ======  ============  ==========================================
Offset      Name            Access  Reset         Fields
==========  ==============  ======  ============  ==========================================
0x000       ``G_ID``        RO      0x424F4C44    [31:0] block identifier
0x004       ``G_PARAM``     RO      build         [7:0] NCH, [15:8] MAX_FFT_LOG2,
                                                  [23:16] ADC_W
0x008       ``G_IRQ``       RO      0x00000000    [NCH-1:0] channel c has an enabled
                                                  status bit set
0x00C       ``G_FFT_STAT``  RO      input         [31:0] low word of the FFT status
                                                  (deadline misses, drops)
0x010       ``G_SCRATCH``   RW      0x00000000    [31:0] scratch, no effect
0x014       ``G_CIR_EXP2``  RO      0x00000000    [7:0] block exponent of the odd-class job
                                                  of a MISO capture, signed, zero for SISO
0x020       ``G_CIR_CTRL``  RW      0x00000000    impulse-response capture control (2.1)
0x024       ``G_CIR_STAT``  RO      0x00000000    impulse-response capture status (2.1)
0x028       ``G_CIR_TAG``   RO      0x00000000    [7:0] frame, [19:8] symbol, [23:20] log2 of
                                                  the job size, [31:24] block exponent, signed
0x02C       ``G_CIR_WOFF``  RO      0x00000000    [31:0] window offset in samples, signed,
                                                  sign-extended from 16 bits
0x030       ``G_CON_CTRL``  RW      0x00000020    constellation capture control (2.1)
0x034       ``G_CON_K0``    RW      0x00000000    [14:0] first carrier captured
0x038       ``G_CON_STAT``  RO      0x00000000    constellation capture status (2.1)
0x03C       ``G_CON_TAG``   RO      0x00000000    [7:0] frame, [19:8] symbol, [22:20] symbol
                                                  type
==========  ==============  ======  ============  ==========================================

Offsets 0x018 to 0x01C and from 0x040 up are unmapped.

2.1 Capture control and status
------------------------------

The behaviour of the two captures is specified in the interface specification
(section 5). The fields of their control registers are listed below. A write
is refused when byte 0 is written with a channel at or above ``NCH``, or, for
``G_CON_CTRL``, with a symbol type outside 1 to 4. Reserved bits read as zero.

==========  =======  ==================  ==================================================
Bits        Name     Register            Meaning
==========  =======  ==================  ==================================================
[0]         ARM      both                write 1 arms, write 0 disarms; reads 1 while armed
[1]         CONT     both                1 continuous, 0 one-shot
[3:2]       CH       both                channel
[6:4]       TYPE     ``G_CON_CTRL``      symbol type, 1 P2, 2 data, 3 closing, 4 DVB-T
[7]         ALL      ``G_CON_CTRL``      1 every carrier, 0 data cells only
[15:8]      FRAME    ``G_CON_CTRL``      frame index to match
[27:16]     SYM      ``G_CON_CTRL``      symbol index to match
[28]        MFRM     ``G_CON_CTRL``      match FRAME
[29]        MSYM     ``G_CON_CTRL``      match SYM
==========  =======  ==================  ==================================================

A write of byte 0 of either control register takes ARM, CONT and CH (and TYPE
and ALL) together and abandons a capture in progress. Bytes 1 to 3 of
``G_CON_CTRL`` and the bytes of ``G_CON_K0`` change the selection of the next
capture only. The cycles in which a control write meets the start of a
capture are given in the interface specification (section 5.3).

Both status registers have the fields below.

==========  =======  ======================================================================
Bits        Name     Meaning
==========  =======  ======================================================================
[0]         ARMED    armed, waiting for a job or symbol or capturing
[1]         BUSY     a capture is running
[2]         DONE     the RAM holds a complete capture
[3]         CUT      the last capture had more words than the RAM, the rest were dropped
[4]         OVW      a capture has started since the last read of this status register
[15:8]      SEQ      captures completed, modulo 256
[31:16]     COUNT    taps (``G_CIR_STAT``, both jobs of a MISO pair) or cells
                     (``G_CON_STAT``) stored by the last capture
==========  =======  ======================================================================

3 Channel Registers
===================

Channel c is at select c, table 0. Offsets 0x030 to 0x03C, 0x0C4 to
0x0DC and from 0x140 up are unmapped.

3.1 Frame configuration, pending copy
-------------------------------------

The pending copy is written by firmware and loaded as one set into a
configuration bank (section 4). Reserved bits read as zero and ignore writes.
The registers are listed below. A write to any of them while ``C_COMMIT``
reads 1 is refused.

==========  ================  ======  ==========  ====================================================
Offset      Name              Access  Reset       Fields (bit position, width)
==========  ================  ======  ==========  ====================================================
0x000       ``C_CFG_MODE``    RW      0x00000014  DVBT [0], LOG2 [4:1] FFT size 10 to MAX_FFT_LOG2,
                                                  EXT [5], MISO [6], CONST [8:7], CAUSAL [9],
                                                  WBANK [12:10] Wiener bank, ALPHA [16:13],
                                                  FC [17] closing symbol present,
                                                  RT [18] reserved tones in use
0x004       ``C_CFG_GUARD``   RW      0x00000000  GI [12:0] guard length in samples
0x008       ``C_CFG_PILOT``   RW      0x00000103  DX [5:0] 1 to 32, DY [10:6] 1, 2, 4, 8 or 16,
                                                  P2DX [14:11] P2 pilot spacing
0x00C       ``C_CFG_FRAME``   RW      0x00000000  LDATA [11:0] data symbols with the closing one,
                                                  NP2 [16:12] P2 symbols 0 to 16, FEFINT [31:24]
                                                  frames between FEF parts (0 none)
0x010       ``C_CFG_KTOT``    RW      0x00000000  KTOT [14:0] active carriers
0x014       ``C_CFG_FEF``     RW      0x00000000  FEFLEN [23:0] FEF part length in samples
0x018       ``C_CFG_AMP0``    RW      0x00000000  ASP [15:0], ACP [31:16], unsigned Q2.14
0x01C       ``C_CFG_AMP1``    RW      0x00000000  AP2 [15:0], AFC [31:16], unsigned Q2.14
0x020       ``C_CFG_SEED``    RW      0x00000000  SEED [10:0] reference sequence seed
0x024       ``C_CFG_CELLS``   RW      0x00000000  CDATA [14:0] data cells of a data symbol,
                                                  CFC [30:16] of the closing symbol
0x028       ``C_CFG_P2``      RW      0x00000000  CP2 [14:0] data cells of a P2 symbol
0x02C       ``C_CFG_NOISE``   RW      0x00000000  NFDATA [15:0] data noise factor, NFP2 [31:16] P2
                                                  noise factor, unsigned Q1.15, zero takes the
                                                  Wiener bank's factor (equalizer specification,
                                                  section 3.6)
==========  ================  ======  ==========  ====================================================

A write to ``C_CFG_FRAME`` is also refused when ``NP2 + LDATA`` exceeds 4,096,
because the symbol index of a frame is 12 bits wide. Every ``LDATA`` from 1
up is taken and equalized. With ``FC`` set, an ``LDATA`` of 1 is a frame whose
only symbol after the P2 symbols is the closing one. An ``LDATA`` of 0 makes
the configuration an acquisition configuration, which delivers no data cells.

Each field holds the largest value that the DVB-T2 and DVB-T frame structures
need at any FFT size and guard, at elementary rates up to 12 MS/s. The fields
whose range is set by the standards are listed below with that value. The
test ``csr_header`` checks every width against this table.

==============  ======  ===========  ===============================================
Field           Width   Largest      Case
==============  ======  ===========  ===============================================
``GI``          13      4,864        32K, guard 19/128
``DX``          6       32           largest spacing of the specification
``DY``          5       16           PP8
``P2DX``        4       6            SISO 32K
``LDATA``       12      2,757        1K, guard 1/16, 250 ms frame at 12 MS/s
``NP2``         5       16           1K
``FEFINT``      8       255          8-bit L1 field
``FEFLEN``      24      3,000,000    250 ms FEF part at 12 MS/s
``KTOT``        15      27,841       32K extended carrier mode
``CDATA``       15      27,841       bounded by ``KTOT``
``CFC``         15      27,841       bounded by ``KTOT``
``CP2``         15      27,841       bounded by ``KTOT``
==============  ======  ===========  ===============================================

The control fields were checked in the same way. The Q8.8 ``C_CPS`` holds the
216.8 core cycles a sample of the 1.7 MHz channel, the window advance and
guard hypotheses hold the longest guard, and the timeouts reach 10.7 s in
65,536-cycle units, longer than two frames with a FEF part between them.

3.2 Control registers
---------------------

Control registers take effect when written. Register n of this group (offset
0x040 + 4n) is word n of the control vector given to the channel, with
``C_COMMIT`` appearing as its flag and ``C_IRQEN`` and ``C_IRQST`` as their
values. The registers are listed below. Every reset value is zero. Bits
outside the listed fields read as zero and ignore writes, the bits above bit
15 of the ``*_HI`` registers among them.

``C_TALIGN`` is a request rather than a setting. ``bol_gi`` acts on it once
for every change of SEQ, which tells two writes of the same value apart, and
applies it by the rule of the guard-interval unit specification (section
4.5). A write with any strobe toggles SEQ. A write to bit 31 has no effect.
A request not yet applied when the channel restarts is dropped and refused.

==========  ==============  ======  ===================================================================
Offset      Name            Access  Fields
==========  ==============  ======  ===================================================================
0x040       ``C_CTRL``      RW      RUN [0], RESTART [1] (write 1 pulses ``csr_restart``, reads 0),
                                    bits [31:2] reserved, read as zero
0x044       ``C_COMMIT``    W1      [0] write 1 commits the pending copy, reads 1 while the commit
                                    is outstanding
0x048       ``C_NOMF_LO``   RW      nominal carrier word [31:0]
0x04C       ``C_NOMF_HI``   RW      nominal carrier word [47:32] in [15:0]
0x050       ``C_NOMT_LO``   RW      Farrow step [31:0], unsigned Q4.44
0x054       ``C_NOMT_HI``   RW      Farrow step [47:32] in [15:0]
0x058       ``C_P1SP_LO``   RW      derotator word of one P1 spacing [31:0]
0x05C       ``C_P1SP_HI``   RW      [47:32] in [15:0]
0x060       ``C_CPS``       RW      [15:0] core cycles a sample, Q8.8
0x064       ``C_AGC``       RW      target RMS [15:0], fast shift [19:16], slow shift [23:20]
0x068       ``C_FELOOP``    RW      DC shift [3:0], IQ shift [7:4], IQ enable [8], DC enable [9]
0x06C       ``C_P1DET``     RW      threshold [15:0] U1.15, split fraction [23:16] U0.8,
                                    bin limit [31:24] U4.4
0x070       ``C_P1DEC``     RW      decode quality threshold [15:0]
0x074       ``C_GIHYP0``    RW      eight registers to 0x090, each guard length [12:0] and
                                    FFT log2 [16:13]
0x094       ``C_GICFG``     RW      hypotheses in use [3:0] 0 to 8, threshold [15:4],
                                    quality average length [19:16] log2 symbols
0x098       ``C_WIN``       RW      window advance [12:0] (delay of the channel centre from the
                                    window start, normally half the guard), centre-carrier
                                    correction enable [16], centre-carrier average shift [23:20]
0x09C       ``C_TRK0``      RW      FLL KP [4:0], FLL KI [9:5], SCO KP [14:10], SCO KI [19:15],
                                    CP search range [26:20] 0 to 64
0x0A0       ``C_TRK1``      RW      CP slope distance [7:0], CP collapse threshold [15:8]
0x0A4       ``C_TOUT``      RW      P1 timeout [15:0], lock timeout [31:16], 65,536-cycle units
0x0A8       ``C_LOSS``      RW      consecutive P1 misses for loss [7:0]
0x0AC       ``C_MERCFG``    RW      symbols to accumulate [15:0], counting data, FC and DVB-T
                                    symbols of a configuration with ``CFG_LDATA`` non-zero
0x0B0       ``C_EQCFG``     RW      noise averaging shift [3:0], 8 to 15 for the CSI accuracy of the
                                    equalizer specification (section 3.7). At the reset value of 0
                                    each continual pilot replaces the noise estimate, so the field
                                    must be written before ``RUN`` is set.
0x0B4       ``C_IRQEN``     RW      [18:0] interrupt enable, one per status bit
0x0B8       ``C_IRQST``     W1C     [15:0] sticky ``EV_*`` events, [16] table access timed out,
                                    [17] impulse-response capture done, [18] constellation
                                    capture done
0x0BC       ``C_TALIGN``    RW      DVB-T frame alignment, SYM [11:0] symbol field of a tag, FRM
                                    [19:12] frame field of the same tag, POS [30:20] position of
                                    that symbol in the DVB-T frame, SEQ [31] read only, toggled by
                                    every accepted write
==========  ==============  ======  ===================================================================

3.3 Status registers
--------------------

The status registers are listed below. A write to a read-only status register
is refused.

==============  ================  ======  ==========  ===========================================
Offset          Name              Access  Reset       Fields
==============  ================  ======  ==========  ===========================================
0x0C0           ``C_ST_STATE``    RO      0x00000200  [7:0] bits 7:0 of the control unit's status
                                                      word, [8] current bank, [9] bank 0 busy,
                                                      [10] bank 1 busy, [11] commit outstanding,
                                                      [12] in acquisition, [13] post-FFT tables
                                                      open in acquisition (section 5.2),
                                                      [31:16] table accesses timed out
                                                      (saturating)
0x0E0 to 0x0FC  ``C_ST_EVCNT``    WC      0x00000000  word w holds the counter of event 2w in
                                                      [15:0] and of event 2w+1 in [31:16]
0x100 to 0x13C  ``C_ST_UNIT``     RO      input       unit u status bits [31:0] at 0x100 + 8u,
                                                      [63:32] at 0x104 + 8u, units in ``ST_*``
                                                      order
==============  ================  ======  ==========  ===========================================

Each event counter is 16 bits wide and saturates at 0xFFFF. A write to an
event counter word clears the low counter when ``pstrb[1:0]`` is not zero and
the high counter when ``pstrb[3:2]`` is not zero. ``EV_DEADLINE`` counts the
FFT engine's deadline events for the channel as well as the channel's own
event bit (once when both fall in one cycle).

3.4 Interrupts
--------------

Each bit of ``C_IRQST`` is set by one source of the channel, listed below, and
stays set until written with 1. A source that fires again while its bit is set
only counts. ``G_IRQ`` bit c is high when channel c has a status bit set whose
``C_IRQEN`` bit is set, and ``irq`` is ``G_IRQ`` ORed and registered, so it
rises two cycles after the source pulse.

===  ===============  =========  ===============================================================
Bit  Name             Source     Set by
===  ===============  =========  ===============================================================
0    ``EV_P1_FOUND``  bol_ctl    the decoded T2 P1 that ends the P1 search, and every decoded P1
                                 (FEF P1s included) from P1_OFFSET to LOCK of the same
                                 acquisition, also a T2 P1 of another S1 or S2 that restarts it
1    ``EV_P1_MISS``   bol_ctl    no decoded P1 inside the gate of a T2 frame at lock
2    ``EV_GI_FOUND``  bol_ctl    the guard confirmed in the GI state
3    ``EV_LOCK``      bol_ctl    lock declared
4    ``EV_LOSS``      bol_ctl    loss of lock (P1 misses, CP collapse, lock timeout), or a
                                 decoded T2 P1 whose S1 or S2 differs from the one latched at
                                 the end of the P1 search, in any state from P1_OFFSET on
5    ``EV_TIMEOUT``   bol_ctl    P1 search or lock timeout
6    ``EV_FEF``       bol_ctl    a FEF part recognized after P1
7    ``EV_OVERRUN``   bol_fft    a job of the channel dropped because its ring overran
8    ``EV_DEADLINE``  bol_fft    a job of the channel completed after its deadline (the FFT
                                 event and the channel's own event bit, once if both come
                                 in one cycle)
9    ``EV_DISCONT``   bol_cell   a symbol left with the discontinuity flag
10   ``EV_FIFO_OVF``  bol_adc    the ADC FIFO overflowed
11   ``EV_P1_BAD``    bol_ctl    a P1 decode below ``CTL_P1Q``
12   ``EV_CFG_LOAD``  bol_csr    a configuration bank loaded
13   ``EV_CP_FOUND``  bol_ctl    the CP integer check passed in the WINDOWS state
14   ``EV_L1_READY``  bol_ctl    P2 or TPS cells usable for L1 (end of the TRACK step)
15   ``EV_SIG_LOSS``  bol_ctl    the ADC signal lost while the channel runs
16   table timeout    bol_csr    a table access of the channel withdrawn after
                                 ``TBL_WAIT_MAX`` request cycles (section 6)
17   CIR done         bol_csr    an impulse-response capture of the channel completed
18   constellation    bol_csr    a constellation capture of the channel completed
     done
===  ===============  =========  ===============================================================

3.5 Settings of the measured figures
------------------------------------

The figures of the README and of the unit specifications were measured with
the control settings below, which firmware can take as a starting point. The
P1 detection and decoding rates were measured in the P1 unit tests, and the
acquisition, lock and MER figures in the top-level tests, where the firmware
stand-in of the testbench writes the values of the last column unless a
test sets its own. A guard of
``G`` samples and the FFT size ``N`` are those of the signal under test.

=============  ==================================  ======================  ==============================
Register       Field                               P1 unit tests           Top-level tests
=============  ==================================  ======================  ==============================
``C_AGC``      target RMS, fast shift, slow shift  not used                8,192, 1, 4
``C_FELOOP``   DC shift, IQ shift, IQ and DC on    not used                10, 10, 1, 1
``C_P1DET``    threshold, split fraction, limit    1,638 (0.05), 128       8,192 (0.25), 128 (0.5),
                                                   (0.5), 64 (4.0)         64 (4.0)
``C_P1DEC``    decode quality threshold            3,277 (0.1)             8,192 (0.25)
``C_GIHYP*``   guard lengths                       not used                N/4, 19N/128, N/8, 19N/256,
                                                                           N/16, N/32, N/128 (T2), the
                                                                           four guards of 2K and 8K
                                                                           (DVB-T)
``C_GICFG``    hypotheses, threshold, filter       not used                7 (T2) or 8 (DVB-T), 1,638
                                                                           (0.4), 3 (average of 8)
``C_WIN``      advance, centre on, average shift   not used                G/2, 1, 4
``C_TRK0``     FLL KP, KI, SCO KP, KI, CP range    not used                8, 14, 12, 18, 1 (T2) or 8
                                                                           (DVB-T)
``C_TRK1``     CP slope distance, collapse         not used                255, 64
``C_TOUT``     P1 and lock timeouts                not used                0, 0 (off)
``C_LOSS``     P1 misses for loss                  not used                4
``C_MERCFG``   symbols to accumulate               not used                16
``C_EQCFG``    noise averaging shift               not used                8
=============  ==================================  ======================  ==============================

4 Configuration Banks
=====================

Each channel has two active banks. At reset both hold the reset value of the
pending copy, bank 0 is current and bank 1 is free. A commit loads the pending
copy as one set into the free bank in the cycle of the next ``gi_frame_start``,
or in any cycle while ``ctl_acq`` is high. In the following cycle
``csr_cfg_cur`` names the new bank, ``csr_cfg_loaded`` pulses and
``C_COMMIT`` reads 0. The bank that was current stays busy.

A ``cell_frame_done`` pulse frees the non-current bank. A pulse naming the
non-current bank reports that its last frame has left. A pulse naming the
current bank reports a frame that started after the switch, and because frames
leave in order, it also means that the older bank has no frame left.

In acquisition the non-current bank is also freed in any cycle in which the
channel is drained and one of the following holds:

* ``ctl_cfg_wait`` is high;
* the channel has restarted (``ctl_gen`` changed or ``ctl_acq`` rose) and
  ``ctl_cfg_wait`` has not risen since.

The channel is drained when ``dat_room`` is high, ``ce_valid`` is low and
every symbol whose last carrier has left ``bol_chest`` has passed its last
carrier to ``bol_cell``. After a restart ``dat_room`` is high only with every
slot of the channel estimator free (unit specification of ``bol_chest``,
section 3.6). Between a restart and the acquisition load the channel issues no
data job, because ``bol_ctl`` holds the windows until ``csr_cfg_loaded``, so
a drained channel then has no symbol that names either bank. A rising edge of
``ctl_acq`` alone no longer frees a bank, because symbols from before a stop
may still be in flight.

When no bank is free at a frame start, the commit waits for the next frame
start (in acquisition, for the next cycle with a free bank). A bank is never
written while it is current or busy.

5 Table RAMs
============

5.1 Shapes
----------

The table ids and shapes are listed below. Every table word is 32 bits and a
write takes the whole word.

====  ================  ================  ===================================================
Id    Name              Words             Layout
====  ================  ================  ===================================================
1     ``TBL_P1_MAP``    32                P1 carrier bitmap, element 32w + b in bit b of word w,
                                          bits past carrier 852 stored and read back as
                                          written
2     ``TBL_S12``       144               S1 and S2 patterns, bit sequences packed as above
3     ``TBL_P1_SCR``    12                P1 scrambling sequence, packed as above
4     ``TBL_CFLAG``     2^(MAX_FFT_LOG2   word w holds carriers 8w to 8w + 7, nibble j for
                        - 3)              carrier 8w + j, bit 1 ``CF_RT``, bit 2 ``CF_TPS``,
                                          bits 0 and 3 ignored by the block, stored and
                                          read back as written
5     ``TBL_PN``        128               frame pilot signs, bit l for symbol l of the frame
6     ``TBL_WIENER``    2,048             word b*256 + p*8 + t for bank b, phase p, tap t,
                                          coefficient Q1.14 in [15:0]; in words b*256,
                                          b*256 + 1 and b*256 + 2, [31:16] holds the
                                          data, the P2 and the causal data noise
                                          factor of bank b, unsigned Q1.15, write only
7     ``TBL_CHFILT``    32                channel filter coefficients, layout in the resampler
                                          section
8     ``TBL_MER``       2^MAX_FFT_LOG2    MER accumulators of the last complete period, one
                                          word per carrier, and the period word in the last
                                          word, read only, layout and reading rule in the
                                          equalizer specification (section 3.8)
9     ``TBL_CIR_CAP``   2^(MAX_FFT_LOG2   impulse-response capture, read only at select 4,
                        - 1)              word n = bin n of the job, Q [31:16], I [15:0]
10    ``TBL_CON_CAP``   2^(MAX_FFT_LOG2   constellation capture, read only at select 4,
                        - 1)              cell n in words 2n (Q [31:16], I [15:0]) and
                                          2n + 1 (carrier [31:16], CSI [15:0], binary16
                                          as on the cell port)
11    ``TBL_CPL``       2^(MAX_FFT_LOG2   continual-pilot lists, word b * 2^(MAX_FFT_LOG2 - 5)
                        - 4)              + i is entry i of the list of configuration bank
                                          b, carrier [14:0], END [15]
====  ================  ================  ===================================================

A word address at or beyond a table's size is refused. Ids 12 to 15 are
unmapped.

A list holds the carriers of its continual pilots in increasing order and ends
at its first entry with END set, whose carrier is ignored, or at its last
word. An empty list is a first entry with END set. A list entry is 16 bits
wide, so bits [31:16] of a written word are ignored and read as zero. A list
that is not in increasing order marks the entries that the walk meets in
order and skips the others (Architecture, section 8.3). The list RAMs are not
reset. Each list has a written bit instead, cleared by reset and set by a
write of its entry 0, and a list whose bit is clear reads as empty in every
copy. Firmware therefore writes the list of a bank again after every reset
before it commits a configuration with data symbols or a DVB-T
configuration into that bank. The two lists of a channel hold ``2 x 2^(MAX_FFT_LOG2 - 5)``
entries of 16 bits, 32,768 bits at 32K and 8,192 at 8K, in each of the three
copies that the classifiers of ``bol_chest`` and ``bol_cell`` and the
tracking unit keep.

5.2 Access while a channel runs
-------------------------------

A table is reached only while its channel is stopped (``C_CTRL.RUN`` low),
except for the accesses below. For a broadcast write the rule applies to every
channel, and one channel that refuses the write refuses it for all.

* A read of any ``TBL_WIENER`` word.
* A write of a ``TBL_WIENER`` bank that is not in use. A bank ``b`` is in use
  while ``CFG_WBANK`` or ``(CFG_WBANK + 1) mod 8`` of either active bank or of
  the pending copy equals ``b``, the second being the bank of the P2 symbols.
* A read of ``TBL_MER``. A write of ``TBL_MER`` is always refused.
* A read or write of ``TBL_CFLAG``, ``TBL_PN`` or ``TBL_WIENER`` while
  ``C_ST_STATE[13]`` reads 1.

``TBL_CPL`` follows its own rule, whether the channel runs or not. A read or
write of the list of bank ``b`` is accepted while bank ``b`` is free (it is not
current, and its busy bit in ``C_ST_STATE`` reads 0) and no commit is
outstanding. Every other ``TBL_CPL`` access is refused. For a broadcast write
the rule applies to every channel.

``C_ST_STATE[13]`` is the acquisition window. It reads 1 exactly while all of
the following hold, and a table access is checked against it in its first
access cycle:

* ``ctl_cfg_wait`` is high (P1_OFFSET and WAIT_CFG, entered on a decoded T2 P1
  or, for DVB-T, on the guard result);
* no commit is outstanding;
* no bank has loaded since two cycles before ``ctl_cfg_wait`` rose, which is
  the first load that ``bol_ctl`` takes as its acquisition configuration;
* the channel is drained (section 4), so no symbol of an older acquisition is
  left in ``bol_chest``, ``bol_eq`` or ``bol_cell`` to read these tables.

The window therefore opens at the earliest in the cycle after ``ctl_cfg_wait``
rises, and later when older symbols are still downstream (an output port held
across a loss of lock, or waiting 32K symbols equalized at the minimum rate).
It closes in the cycle after a ``C_COMMIT`` write of 1. A ``C_COMMIT`` write
whose bit 0 is 0, or whose ``pstrb[0]`` is 0, commits nothing and leaves the
window as it was. A commit that is already outstanding when ``ctl_cfg_wait``
rises keeps the window closed for that acquisition. It loads once a bank is
free, and ``bol_ctl`` takes that load as the acquisition configuration, also
when it lands in P1_OFFSET.

Firmware answers ``EV_P1_FOUND`` (or ``EV_GI_FOUND``) by waiting for bit 13,
loading the tables for the FFT size of the S2 latched at the end of the P1
search (``lock_s2`` in the control unit's status word), then writing and
committing the acquisition configuration, which loads at once. In the window
every ``TBL_WIENER`` bank may be written, also one that is in use, because no
symbol of the channel can read it until the load. Outside the window the
Wiener rule of the list above applies.

These rules are applied once, by the register block in the first access
cycle, and a refused access ends with ``pslverr`` and never reaches the
table bus. The owner of a table performs every access that reaches it. The
decision holds for the whole access, because no register can be written while
it waits and a bank load only copies the pending copy, which the rule
includes. The noise factors in bits [31:16] of Wiener words ``b * 256`` to
``b * 256 + 2`` are written by the equalizer in the cycle in which the channel
estimator writes the coefficient of the same word, so the two are written
together or not at all.

The continual-pilot set changes with the configuration bank. Firmware writes
the list of the free bank for the pilot pattern and carrier mode that L1
reports and then commits the frame configuration, which loads into that
bank at the next frame start (Architecture, section 8.3). A list access
waits for no free cycle, because no symbol reads the list of a free bank.

5.3 Capture reads
-----------------

A capture read returns the word when the capture's DONE bit is 1 and the word
is below COUNT (``TBL_CIR_CAP``) or below twice COUNT (``TBL_CON_CAP``). Every
other capture read is refused, in particular a read while a capture runs,
before the first capture, after an abandoned one and past the stored words.
A refused read changes nothing in the capture.

6 Outcome of Concurrent Requests
================================

The outcome wherever two requests meet on one address or resource is given
below.

=============================================  ================================================
Requests                                       Outcome
=============================================  ================================================
APB access and the datapath on one table RAM   the owner acknowledges in a free cycle; with no
                                               acknowledge in 64 request cycles the access
                                               ends with ``pslverr`` in its 66th access cycle,
                                               the request is withdrawn, ``C_ST_STATE[31:16]``
                                               counts it and ``C_IRQST[16]`` is set
Pending register write in the cycle of a bank  the write is refused with ``pslverr``, because
load                                           a load needs an outstanding commit; the load
                                               copies the values written before the commit
``C_COMMIT`` write in the cycle of a frame     the commit is recorded at the end of that
start                                          cycle and loads at the next frame start
Host write to a Wiener bank in use, outside    refused with ``pslverr``, no write
the acquisition window
Host write to any Wiener bank in the           performed; no symbol of the channel reads a
acquisition window                             Wiener bank until the load (section 5.2)
Wiener write and a bank load in one access     decided in the first access cycle; the load
                                               cannot add a bank in use (section 5.2)
Broadcast Wiener write                         refused with ``pslverr`` for all channels if
                                               one refuses; otherwise coefficient and noise
                                               factor are written in every channel
Core reset during a Wiener write               coefficient and noise factor are both written
                                               or both unchanged; neither is reset
Wiener write on a stopped channel with         performed; the coefficients change at once,
symbols in flight                              the noise factor from the next symbol
Table access while ``ctl_cfg_wait`` is high    refused with ``pslverr``, no write, whether the
and a commit is outstanding                    commit was written in the window (the window
                                               closes in the cycle after it) or before
                                               ``ctl_cfg_wait`` rose (the window never opens)
``C_COMMIT`` written with bit 0 at 0 in the    nothing is committed and the window is unchanged
window
Table access while ``ctl_cfg_wait`` is high    refused with ``pslverr``, no write, until the
and older symbols are still downstream         channel is drained
Window table write and a read of the same RAM  cannot meet, because the window opens only when
by a symbol of an older acquisition            the channel is drained
Restart that does not raise ``ctl_acq`` (a     the non-current bank is freed once the channel
``ctl_gen`` change in acquisition) with a      is drained, and the next acquisition load
bank busy                                      proceeds
Drain release in the cycle of a load           ignored; the older bank is freed in the next
                                               drained cycle
Decoded P1 in P1_OFFSET or WAIT_CFG            ``EV_P1_FOUND`` is set and the window does not
                                               reopen; a FEF P1 or a T2 P1 of the latched S1
                                               and S2 changes nothing else; a T2 P1 of another
                                               S1 or S2 sets ``EV_LOSS`` and restarts the
                                               acquisition
Table access whose first access cycle is the   refused with ``pslverr``, no write, because the
cycle of the acquisition load                  load needs an outstanding commit
Table access after the acquisition load, in    refused with ``pslverr``, no write, unless the
the wait before windows start or later         channel is stopped or another case of section
                                               5.2 applies
``C_COMMIT`` write while a window table        cannot meet, because APB serves one transfer
access waits for its acknowledge               at a time; the table write lands before the load
Channel restart while a window table access    the access completes; it is not withdrawn
waits for its acknowledge
Frame-done pulse in the cycle of a load        ignored; the older bank is freed by the next
                                               pulse
``TBL_CPL`` access and a bank load in the      refused with ``pslverr``, no write, because the
same first access cycle                        load needs an outstanding commit
``TBL_CPL`` write to the current or a busy     refused with ``pslverr``, no write; the bank
bank                                           is written once it is free
``C_COMMIT`` write while a ``TBL_CPL`` write   cannot meet, because APB serves one transfer
waits for its acknowledge                      at a time; the list is complete before the load
Bank load at a frame start after a list write  the configuration and its list take effect
                                               together for every symbol of that frame
``C_TALIGN`` write whose SEQ change is at the  applies to the frame's first symbol, which has
input of ``bol_gi_win`` in the cycle in which  not been requested; the frame start already
it starts a frame at position 0 of the         given stands (``gi_frame_start``, and any
alignment in force, or later before that       committed configuration loads), so a write that
frame's first window                           moves the symbol off position 0 leaves a locked
                                               frame with no symbol before the partial frame;
                                               one cycle earlier the write holds the frame
                                               start off and the partial frame starts without
                                               it
Disagreeing ``C_TALIGN`` write that gives the  no partial frame; the symbol starts a complete
next symbol position 0                         locked frame and carries the discontinuity
                                               flag, which marks the frame that was cut short
``C_IRQST`` clear and a new event on one bit   the event wins and the bit stays set
``TBL_MER`` read and the swap of the MER sets  the read returns the word of the set that was
                                               complete in its first RAM cycle; the period
                                               word read before and after the carriers shows
                                               the swap (equalizer specification, 3.8)
``TBL_MER`` read whose first RAM cycle is the  the read returns the word of the period
cycle of the swap                              complete before the swap, the one named by a
                                               period word read before it; that set starts
                                               accumulating only in the next cycle
``TBL_MER`` read and a channel restart         a read whose first RAM cycle follows the
                                               restart returns zero
Capture read and a capture that starts in its  refused with ``pslverr``, the capture runs
first access cycle
Capture control write (byte 0) and the first   the write wins, the beat starts no capture
beat of a job or symbol in the same cycle
Capture control write (byte 0) while a         the capture is abandoned, DONE stays 0, ARM
capture runs                                   as written
Restart of the captured channel while a        the capture is abandoned and stays armed, no
capture runs                                   done event, COUNT holds the words stored
Event counter clear and a new event            the clear wins and the counter reads 0
Cells of two channels for one output port      round-robin cell by cell, ``TID`` is the
                                               channel, order within a channel is kept
=============================================  ================================================
