=====================================
bol_ctl: Acquisition and Lock Control
=====================================

1 Function
==========

``bol_ctl`` sequences the acquisition of one channel, declares lock, detects
loss of lock and restarts the channel without a reset. It enables the other
units step by step, loads the frequency offset measured from P1 and gathers
the channel's event pulses. The ports follow the ``u_ctl`` instance of
``bol_demod``.

The settle times are build parameters, listed below.

===============  ========  ==========================================================
Parameter        Default   Use
===============  ========  ==========================================================
``RESTART_CYC``  64        cycles held in RESTART before AGC
``AGC_CYC``      65,536    cycles of fast AGC before the P1 or guard search
``TRACK_CYC``    65,536    cycles of loop tracking before P2 or TPS cells are used
===============  ========  ==========================================================

2 States
========

The machine leaves IDLE only while ``CTL_RUN`` is high, and returns to IDLE
whenever it is low. The states and their exits are listed below.

=============  ===========================================  =================================
State          Outputs                                      Exit
=============  ===========================================  =================================
IDLE           none                                         ``CTL_RUN`` high
RESTART        ``ctl_restart`` pulse on entry, ``ctl_gen``  settle time over,
               stepped (see below), ``ctl_agc_fast``        ``adc_sig_present`` high and
                                                            ``csr_drained`` high
AGC            ``ctl_agc_fast``                             settle time over, to P1_SEARCH
                                                            (T2) or GI (DVB-T)
P1_SEARCH      ``ctl_p1_en``                                decoded T2 P1 (``p1_dec_ok``)
P1_OFFSET      ``ctl_p1_en``, offset multiply               offset loaded, to WAIT_CFG
WAIT_CFG       ``ctl_p1_en``                                ``csr_cfg_loaded``, to GI (T2)
                                                            or WINDOWS (DVB-T); 2^23
                                                            samples without it, to RESTART
GI             ``ctl_gi_en``                                ``gi_found_valid``, to WINDOWS
                                                            (T2) or WAIT_CFG (DVB-T)
WINDOWS        ``ctl_win_en``, ``ctl_cp_en``                ``trk_cp_valid`` with ``trk_cp_ok``,
                                                            for DVB-T also ``gi_sp_ok``; 2^23
                                                            samples without it, to RESTART
TRACK          as WINDOWS and ``ctl_trk_en``                settle time over
WAIT_L1        as TRACK                                     ``gi_frame_start`` with
                                                            ``CFG_LDATA`` non-zero and the
                                                            FEF phase confirmed (section 5)
LOCK           as TRACK and ``ctl_out_en``                  loss of lock
=============  ===========================================  =================================

``ctl_gen`` steps on entry to RESTART only when RESTART has been left since
the previous step, and RESTART is left only once ``csr_drained`` shows that no
symbol of the channel remains between the FFT and the cell mapper. A RESTART
abandoned through IDLE and entered again keeps the generation, which has no
symbol yet. So at most two generations, the current one and the one before
it, exist in the channel, and the two-bit generation cannot wrap onto a
generation in flight (architecture, section 6.3). ``csr_drained`` is sampled
only once the settle time is over, ``RESTART_CYC`` cycles after the pulse at
the least, so a drain flag from before the restart is never used. The
drain is bounded by the four data-delay slots that the channel estimator
releases at a restart. At 32K each holds 27,841 carriers, equalized at one
carrier every four cycles, so the drain takes at most 445,456 cycles
(1.11 ms at 400 MHz). The three symbols that wait at lock take about
334,000 cycles (0.84 ms).

Events of P1 seen in IDLE, RESTART and AGC are discarded. ``ctl_p1_en``
stays high from P1_SEARCH on for T2, so P1 keeps feeding the frame flywheel,
and is never raised for DVB-T.

``ctl_acq`` follows the state one cycle later. It is high from RESTART to
TRACK, so a committed configuration loads at once, and low after reset, in
IDLE and in LOCK. A commit made in IDLE therefore loads when the next
acquisition starts. In WAIT_L1 it is low for T2 and high for DVB-T.
``ctl_cfg_wait`` also follows the state one cycle later and is high in
P1_OFFSET and WAIT_CFG, where ``bol_csr`` lets firmware load the post-FFT
tables for the FFT size just found.

S1 and S2[3:1] are latched on leaving P1_SEARCH and shown in the status word.
In P1_SEARCH only the decoded T2 P1 that ends the search sets
``EV_P1_FOUND``. A FEF P1 decoded there sets no event and moves no state.
Every decoded P1 from P1_OFFSET to LOCK of the same acquisition sets
``EV_P1_FOUND``, FEF P1s included. A FEF P1 or a T2 P1 with the latched S1
and S2 moves no state and changes nothing else there. A T2 P1 with another
S2 or another mode restarts the acquisition (section 4) and raises
``EV_LOSS`` in the cycle in which it sets ``EV_P1_FOUND``. The FFT size that
``bol_gi`` takes from the last decoded non-FEF P1 therefore always equals
the latched one. The latched S1 stays that of the acquired P1 while the
channel switches between T2_SISO and T2_MISO. A ``csr_cfg_loaded`` pulse that arrives in P1_OFFSET is held and
ends WAIT_CFG in its first cycle, which is how a commit that was outstanding
before the P1 decision becomes the acquisition configuration. A pulse that
arrives in P1_SEARCH is dropped, as the table window of ``bol_csr`` assumes.

Firmware that commits on ``EV_P1_FOUND`` without waiting for the table window
therefore commits after S1 and S2 are latched, and its load lands in
P1_OFFSET or later and ends WAIT_CFG with no timeout. Raising the event for
a FEF P1 in the search would let such a commit land in P1_SEARCH, where it is
dropped, and would leave the channel in WAIT_CFG until ``CTL_TOUT_LOCK``
(``fef_event_commit_1k``). After a host restart firmware must clear
``EV_P1_FOUND`` before it waits for the event, because an event left from
the previous acquisition leads to the same drop.

The acquisition configuration that firmware commits for WAIT_CFG selects the
Wiener bank of the network, as the frame configuration will, so P2 symbols
take the same bank before and after lock (Bolero-DEMOD Architecture,
section 7). Windows start in WINDOWS from the last decoded P1, and the P2
symbols of that frame still held in the ring are transformed before the CP
check of ``bol_trk``. The fractional step made at the guard found reaches
them through the rotation of ring reads in ``bol_gi``, but an integer
offset that the CP check corrects, and the P1 fraction error where the step
waits for the CP result, stay in them on the L1 port. ``EV_L1_READY`` marks
the P2 cells that are usable for L1.

A T2 frame configuration committed in WAIT_L1 loads at the next
``gi_frame_start``. WAIT_L1 checks ``CFG_LDATA`` two cycles after every
``gi_frame_start``, once a bank loaded at that frame start has reached
``cfg_vec``, and enters LOCK when it is non-zero. ``ctl_out_en`` rises in the
following cycle. A frame configuration that was committed before WAIT_L1 has
loaded at once, and lock then waits for the first frame start in WAIT_L1.

A DVB-T channel has no frame start during acquisition. It keeps ``ctl_acq``
high in WAIT_L1, so the full configuration loads at once when committed.
Firmware decodes TPS from the L1 port, commits the configuration and names a
symbol's frame position in ``C_TALIGN``. ``bol_gi`` starts the first locked
frame at the next symbol of position 0 once both are in force (the
guard-interval unit specification, section 4.5), and the channel enters LOCK
at that frame start. The order of the commit and the alignment write is free,
and a DVB-T configuration with ``CFG_LDATA`` set may be committed at any time
of the acquisition, before TPS is decoded as well as after.
Loss of lock for DVB-T comes from a CP collapse or from ``CTL_TOUT_LOCK``,
counted from the end of AGC, and the restart clears the alignment.

A DVB-T channel leaves WINDOWS only once ``gi_sp_ok`` is high as well, so the
window placement of TRACK never acts on an impulse response estimated with
the wrong scattered-pilot phase. ``EV_CP_FOUND`` can then be raised by more
than one CP check before the state moves.

3 Offset
========

The offset is loaded as

    ctl_frq_off = floor((p1_dec_int * 2^15 + p1_dec_frac) * CTL_P1SP / 2^15)

in 48 bits. The 24-bit signed total is multiplied by the 48-bit spacing one
16-bit slice at a time, with the slice product and the accumulation in
separate register stages, and the result is loaded within six cycles of the
decode. The only quantization is the floor of the final shift, below one LSB
of the derotator word. ``ctl_frq_off`` returns to zero at every restart.

``ctl_frq_load`` pulses for one cycle together with the load, once in every
acquisition. ``ctl_frq_off`` changes in no other cycle except to return to
zero at a restart. ``bol_gi`` uses
it to skip the acquisition windows whose samples passed the derotator before
the load (Bolero-DEMOD Architecture, section 4.2).

4 Timeouts and Loss of Lock
===========================

Both timeouts count in units of 65,536 cycles from a shared prescaler, so a
timeout fires between ``T - 1`` and ``T`` units after its start, and a value of
zero disables it. The conditions below restart the channel from RESTART.

==================================  ================================================
Condition                           Events
==================================  ================================================
``CTL_TOUT_P1`` in P1_SEARCH        ``EV_TIMEOUT``, search continues, no restart
``CTL_TOUT_LOCK`` from the end of   ``EV_TIMEOUT``, ``EV_LOSS``
the P1 search (T2) or AGC (DVB-T)
to LOCK, started again at every
frame start refused for the FEF
phase (section 5)
``CTL_LOSS`` consecutive            ``EV_LOSS``; a decoded T2 P1 clears the count,
``gi_ev_p1_miss`` at T2 lock        zero disables
``trk_collapse`` in LOCK, in DVB-T   ``EV_LOSS``
TRACK and WAIT_L1, or in T2 TRACK
and WAIT_L1 as described below
decoded T2 P1 (not FEF) whose S1    ``EV_LOSS``
or S2[3:1] differs from the one
latched on leaving P1_SEARCH, in
any state from P1_OFFSET to LOCK,
except a change of S1 between
T2_SISO (0) and T2_MISO (1)
eight ``trk_cp_valid`` in a row     ``EV_LOSS``
without ``trk_cp_ok`` in WINDOWS
(section 4.1)
2^23 samples (``smp_take``) in      ``EV_LOSS``
T2 WINDOWS without
``trk_cp_valid``, or in DVB-T
WINDOWS from its entry
(section 4.1)
2^23 samples (``smp_take``) in      ``EV_LOSS``
WAIT_CFG without a load
(section 4.5)
``2 CFG_FEFINT + 3`` frame starts    ``EV_LOSS``
in WAIT_L1 refused for the FEF
phase (section 5)
``gi_p1_slip``, the third refuted   ``EV_LOSS``
acquisition P1, in T2 WINDOWS,
TRACK or WAIT_L1 (section 4.3)
``adc_sig_present`` falling         ``EV_SIG_LOSS``; RESTART then waits for the signal
``csr_restart``                     none
==================================  ================================================

A restart pulses ``ctl_restart``, steps ``ctl_gen`` and clears the offset, so
every loop returns to its nominal setting.

During T2 acquisition there is no flywheel, so windows continue across a FEF
part until the decode of its P1 stops them, up to 10,240 samples after the
P1 start. When that P1 is missed they continue to the next decoded T2 P1,
after the whole FEF part. The noise windows in between raise
``trk_collapse``, and the collapse then holds its level until a window falls
on the signal again. In T2 TRACK and WAIT_L1 a collapse is therefore a loss
in two cases only.

1. It has lasted four symbols with valid CP products (``trk_col_valid``)
   since a decoded T2 P1 that arrived while it lasted. The windows restart
   from that P1, so a collapse that outlasts it by the hold-off has another
   cause than a FEF part. The count waits for that P1 again after a decoded
   FEF P1, a ``gi_ev_fef`` and a ``gi_ev_p1_miss`` with no
   ``gi_frame_start``, all of which stop the windows.
2. It has lasted 2^23 elementary-rate samples (``smp_take``) in all. This is
   longer than the longest FEF part of the T2 standard (2^22 - 1 samples),
   its P1 decision and the symbols after it, so a missed FEF P1 never
   reaches it, and it ends a collapse that no T2 P1 follows without the lock
   timeout.

Both counts return to zero when the collapse ends or the state leaves TRACK
and WAIT_L1. The hold-off is counted in the symbols that can clear the
collapse, because only those can show the signal back. At 16K and 32K with
one P2 symbol the first data symbol after P2 has no CP products, and the
first symbol with products ends at least 41,344 samples after the decode
(16K). A count of samples shorter than that expires on a signal that stayed,
and at 8K guard 1/4 a count of 16,384 samples left about 140 samples. The
symbols of the old timing still in the transform and tracking pipeline when
the decode arrives count too, so the hold-off covers fewer than four
symbols of the restarted frame. A real loss of signal normally ends the acquisition
through ``adc_sig_present``. Without it, the collapse is declared at the
fourth symbol with products after the next decoded T2 P1, or after 2^23
samples (0.92 s at 9.14 MS/s and 4.5 s at 1.845 MS/s) when no P1 is decoded.

4.1 CP check without a margin
-----------------------------

Near half a carrier of residual offset the CP power is shared almost equally
by two candidates, and the CP check of ``bol_trk`` can miss its 9/8 margin
on every sweep (bol_trk Tracking, section 3.6). The window step is therefore
bounded by a count of sweeps rather than by ``CTL_TOUT_LOCK``. Every
``trk_cp_valid`` without ``trk_cp_ok`` in WINDOWS adds one to a count that
WINDOWS clears on entry and a good result clears. The eighth failed sweep in
a row restarts the channel with ``EV_LOSS``. A sweep takes
``ceil((2 CTL_CPRNG + 1) / 16)`` symbols, so the bound is 8 to 72 symbols.
The restart measures the P1 offset again, and a residual that was near half
a carrier by chance is then small. A residual that stays near half a carrier,
for example from a bias of the P1 fraction, restarts the channel again each
time. A half-carrier step of the derotator after the failed sweeps would
cure that case as well, but it is not part of this design. For DVB-T the
count covers the CP results only. A good CP result while ``gi_sp_ok`` is
still low clears it.

Windows that end no sweep at all, as when no T2 P1 is decoded after a FEF
P1 has stopped them, restart the channel with ``EV_LOSS`` after 2^23
elementary-rate samples without a ``trk_cp_valid``. Every CP result starts
this count again. The bound lies above one T2 frame and the longest FEF part
of the standard together, the widest gap between two acquisition P2
symbols.

A DVB-T channel also needs the scattered-pilot phase (``gi_sp_ok``) to leave
WINDOWS, and good CP results can keep coming while the phase is never
confirmed. For DVB-T the same count therefore starts at the entry to WINDOWS
and no CP result starts it again, so WINDOWS ends with ``EV_LOSS`` 2^23
samples after its entry whatever the CP results and the phase. The phase is
normally confirmed with the fourth to seventh windowed symbol, and eight
failed sweeps take at most 72 symbols, whereas 2^23 samples are 819 symbols
at 8K with guard 1/4.

The sample of the cycle that enters WINDOWS is the first one counted, and
the count is complete in the cycle after the 2^23-th sample, which is the
last cycle of WINDOWS. A good CP result (with ``gi_sp_ok`` high in DVB-T)
moves the channel to TRACK in every cycle of WINDOWS, the last one
included. The bound restarts the channel with ``EV_LOSS`` only when no such
result came, in T2 and DVB-T alike, as a load in the last cycle of WAIT_CFG
wins over its bound (section 4.5). A failed CP result in the last cycle does
not start the count again, and the channel restarts with ``EV_LOSS``. A
result one cycle later finds the channel in RESTART. WINDOWS and WAIT_CFG exclude each other, so their two
bounds share one count of 24 bits.

4.2 P1 decisions after a return
-------------------------------

After a loss of signal the channel restarts, and the AGC returns to its
nominal word. A signal that comes back hotter clips the ADC until the AGC
has stepped down, and a P1 decided then can have a coarse timing hundreds of
samples late. Two rules keep such a P1 from steering the acquisition, and
neither depends on ``CTL_TOUT_LOCK``. ``bol_p1`` reports a P1 whose samples
or decision meet the AGC burst mode as a failed decode (bol_p1 P1 Detector
and Decoder, section 2.8). A P1 decided before the burst mode starts is
checked by ``bol_gi`` against the next decoded P1 (section 4.3).

4.3 P1 timing check
-------------------

``bol_gi`` checks the P1 from which the acquisition windows were placed
against the next decoded P1, which must lie on the same symbol grid
(guard-interval unit specification, section 4.2). A P1 off that grid can
mean that the anchor was late, as after a return while the ADC clips, or
that a P1 between the two was missed, such as the P1 of a FEF part whose
length is not known before the frame configuration. ``bol_gi`` therefore
takes the first two such P1s since the restart as the new anchor of the
acquisition frame, with the window offset back at zero, and reports nothing.
The third pulses ``gi_p1_slip``, and in T2 WINDOWS, TRACK and WAIT_L1 the
channel restarts with ``EV_LOSS``. The P1 timing then does not repeat from
frame to frame, and the restart returns every loop to its nominal setting.
``gi_p1_slip`` is ignored in the other states.

The loops keep what they measured on the windows of a late anchor. A
displacement of every window leaves the CP power and the phase change
between consecutive symbols unchanged. An integer offset that is wrong
nonetheless appears as a collapse after the re-anchor, which is a loss four
symbols with valid CP products after the next decoded T2 P1 (section 4).

4.4 Mode switch
---------------

A change of S1 between T2_SISO and T2_MISO with the same S2[3:1] is a switch
of the transmission mode within one acquisition, not a loss of lock. The mode
of each frame is carried by ``CFG_MISO`` in the configuration bank that
firmware commits from the L1 of the frame before, and it takes effect with
that bank at a frame start (architecture specification, section 6.5). Any
other change of S1, and every change of S2[3:1], still restarts the channel,
because the frame structure or the FFT size then no longer matches the
acquisition.

4.5 Configuration wait
----------------------

WAIT_CFG normally ends at the load of the acquisition configuration
(section 2). A load that lands before P1_OFFSET is dropped, and with
``CTL_TOUT_LOCK`` at zero nothing else would end the wait. Firmware can meet
this after a restart from lock. Every decoded P1 at lock raises
``EV_P1_FOUND``, so the event is usually still set when a loss of signal
restarts the channel, and a T2 P1 of another S2 at lock raises
``EV_P1_FOUND`` and ``EV_LOSS`` in the same cycle. Firmware that sees the
event then commits at once, and the commit loads in RESTART or AGC, where
``ctl_acq`` is already high. A DVB-T commit that loads before the guard is
found is dropped in the same way.

WAIT_CFG therefore has its own bound. When 2^23 elementary-rate samples
(``smp_take``) have passed in WAIT_CFG without a load, the channel restarts
with ``EV_LOSS`` in the next cycle, for T2 and DVB-T alike. A load in that
cycle wins and the channel goes on to GI or WINDOWS. The bound is counted in
samples rather than in decoded T2 P1s because a DVB-T channel has neither P1
nor frame starts in acquisition, and because a count of samples also ends a
wait in which no P1 is decoded. It lasts 0.92 s at 9.14 MS/s and 4.5 s at
1.845 MS/s. Firmware that answers the event waits for the table window,
which opens once the channel has drained, within 1.11 ms (section 2), and
then writes the 4,096 words of ``TBL_CFLAG`` for 32K and the configuration.
At the highest sample rate the bound leaves more than 200 us for each of
these writes, so a slow host is not taken for a lost load.

5 FEF
=====

``gi_ev_fef`` sets ``ctl_trk_freeze`` until the next decoded T2 P1 or the next
``gi_frame_start``. A ``gi_ev_p1_miss`` with no ``gi_frame_start`` in the same
cycle does the same. It comes from a gate of ``bol_gi`` that released no
windows, a FEF slot or a gate closed while the FEF phase is not confirmed
(guard-interval unit specification, section 4.6). At lock ``ctl_fe_freeze``
follows the freeze, so the front-end loops do not track the FEF part.

The FEF phase is confirmed while ``gi_fef_ok`` is high, that is, once a gate
of the flywheel has taken a decoded FEF P1 since the restart, or has taken
the T2 P1 that ends the first locked frame after an acquisition FEF P1 which
the loaded configuration placed (guard-interval unit specification, section
4.6). Any other FEF P1 decoded in acquisition or outside a gate does not
count. When the loaded frame
configuration has a non-zero ``CFG_FEFINT``, a T2 channel leaves WAIT_L1 for
LOCK only with the phase confirmed, at the first ``gi_frame_start`` after that
FEF P1 whose bank has a non-zero ``CFG_LDATA``. The flywheel of ``bol_gi``
therefore never counts FEF slots from a guessed phase while cells leave as
data, and a FEF P1 missed at lock is always placed in a FEF slot
(architecture, section 4.2). Until then a gate that closes with no decision
releases no windows, so no FEF part is windowed before lock either. The rule
does not apply with ``CFG_FEFINT`` zero or to DVB-T.

The wait for the phase lasts up to ``CFG_FEFINT`` T2 frames and one FEF part
after the frame configuration has loaded, and longer when FEF P1s are missed.
At long FEF intervals this exceeds the largest ``CTL_TOUT_LOCK``, so the
timeout does not measure it. A ``gi_frame_start`` in WAIT_L1 whose bank has a
non-zero ``CFG_LDATA`` and at which lock is refused only for the FEF phase
restarts the count of ``CTL_TOUT_LOCK``. The timeout then needs to cover one
T2 frame and one FEF part, the longest gap between two frame starts. The wait
has its own bound instead. The ``2 CFG_FEFINT + 3``-th such frame start
restarts the channel with ``EV_LOSS``. A flywheel in step passes a FEF slot
within every ``CFG_FEFINT + 1`` frame starts, so the bound is reached only
when two FEF P1s in a row were missed or the flywheel is out of step with the
frames. Because the frame timing of ``bol_gi`` restarts from every decoded T2
P1 after such a gate, every T2 frame gives one frame start.

When the first FEF P1 after the configuration load is missed, its gate
releases no windows and the frame timing waits for the next decoded T2 P1. A
FEF P1 decoded outside a gate leaves ``gi_fef_ok`` low, so lock waits for the
next FEF P1 that a gate takes and the flywheel is in step when it is
declared.

6 Events and Status
===================

``ctl_ev`` carries one-cycle pulses, registered one cycle after their cause.

=================  ==============================================================
Event              Cause
=================  ==============================================================
``EV_P1_FOUND``    decoded T2 P1 that ends P1_SEARCH, and every decoded P1 up to LOCK
``EV_P1_MISS``     ``gi_ev_p1_miss`` at lock
``EV_GI_FOUND``    ``gi_found_valid`` in GI
``EV_LOCK``        entry into LOCK
``EV_LOSS``        loss of lock (section 4)
``EV_TIMEOUT``     either timeout
``EV_FEF``         ``gi_ev_fef`` after the P1 search
``EV_OVERRUN``     ``fft_drop``
``EV_DEADLINE``    ``fft_late``
``EV_DISCONT``     ``cell_discont``
``EV_FIFO_OVF``    ``adc_ev_ovf``
``EV_P1_BAD``      failed P1 decode after AGC
``EV_CFG_LOAD``    ``csr_cfg_loaded``
``EV_CP_FOUND``    ``trk_cp_valid`` with ``trk_cp_ok`` in WINDOWS
``EV_L1_READY``    entry into WAIT_L1
``EV_SIG_LOSS``    ``adc_sig_present`` falling while running
=================  ==============================================================

The fields of ``ctl_stat`` are listed below.

==========  ================================================================
Bits        Field
==========  ================================================================
3:0         state, in the order of section 2 from IDLE = 0 to LOCK = 10
4           locked
5           FEF freeze
6           DVB-T
10:8        S1 of the acquired P1
13:11       S2[3:1] of the acquired P1
15:14       ``ctl_gen``
23:16       consecutive P1 misses
31:24       restarts since reset
39:32       last P1 integer offset
55:40       last P1 fractional offset
63:56       DVB-T symbols dropped with a partial frame (``cell_part_drop``),
            saturating at 255, cleared by a core reset only
==========  ================================================================

7 Tests
=======

The tests are registered in ``dv/unit/ctl/tests.txt``.
``dv/checkers/ctl_chk.sv`` is bound to ``bol_ctl`` and checks the state
encoding, the restart pulse and generation step, that a generation is never
stepped onto one that may still be in the channel (``a_gen_not_live``, with
the generations in flight tracked from the steps and ``csr_drained``), that
RESTART waits for the drain no longer than 524,288 cycles (the power of two
above the bound of section 2), IDLE without
``CTL_RUN``, the
cleared offset at restart, the consistency of the enables, ``ctl_acq`` low in
IDLE, in T2 WAIT_L1 and while ``ctl_out_en`` is high, entry into LOCK
exactly three cycles after a ``gi_frame_start`` and, with FEF parts, only
with ``gi_fef_ok`` high, and the restart at the eighth failed CP sweep and after
2^23 samples in WINDOWS without a CP result, counted in DVB-T from the entry
to WINDOWS whatever the CP results (``a_cp_wait_dvbt``). A good CP result in
the last cycle of WINDOWS stops that restart (``a_cp_wait_restart``), and in
DVB-T it enters TRACK unless a timeout, a loss of signal or a host restart
comes in the same cycle (``a_cp_wait_last``). The checker counts
the samples of WAIT_CFG itself and requires the state to leave WAIT_CFG in
the cycle after the 2^23-th one, into RESTART with ``EV_LOSS`` when no load
came (``a_cfg_wait_bound``, ``a_cfg_wait_loss``).

The unit tests model ``csr_drained``. The drain that the other units form is
checked at the top level, where ``dv/checkers/gen_chk.sv`` is bound to
``bol_demod`` in every top-level test. For each channel it asserts that the
generation steps by one and never while a beat of the previous generation is
still allowed, and that every transform unload beat and every equalized cell
carries the current generation or, from the step until RESTART is left, the
one before it. ``restart_burst_hold_1k`` holds both output ports of a
locked 1K channel for 300,000 cycles and then writes six host restarts, each
as soon as the previous RESTART is left and the first repeated within it.
Every restart must step the generation by one, the first RESTART must last
longer than the repeat, and after the release at most the two cells already
offered may leave the cell port.

===========================  ================================================================
Test                         Content
===========================  ================================================================
``ctl_sequence``             every state and every event visited, the P1 decode during AGC
                             discarded, ``ctl_acq`` low after reset and in IDLE, a
                             configuration bank modelled on the load rule (next frame start,
                             or at once while ``ctl_acq`` is high) with a commit in IDLE
                             loaded when acquisition starts, a T2 frame configuration
                             committed in WAIT_L1 that waits 50 cycles for the frame start
                             with no lock, one committed early in TRACK, a DVB-T frame
                             configuration loaded at once with lock at the following frame
                             start, a failed decode, the offset against an independent
                             128-bit model for five offsets, loss on misses with a good P1
                             between, P1 of another size, T2_MISO P1 at lock and the return
                             to T2_SISO with lock kept, T2_MISO P1 of another size and P1 of
                             an S1 outside that pair restarting, a FEF P1 in P1_SEARCH
                             that sets no event and moves no state, with a load pulse
                             after it dropped, the next T2 P1 setting ``EV_P1_FOUND`` and
                             left in WAIT_CFG, and a load after that event ending it, a load
                             pulse in P1_OFFSET taken in WAIT_CFG, a FEF P1 and a P1 of the
                             same size in WAIT_CFG ignored, a P1 of another size in GI and in WAIT_CFG
                             restarting, CP collapse at lock and in T2 acquisition (held
                             off, cleared by a FEF P1, a loss at the fourth symbol with
                             valid CP products after the next T2 P1), with
                             ``CFG_FEFINT`` 3 no lock at two frame starts before the
                             phase is confirmed and lock at the frame start after it,
                             the phase forgotten at a restart, loss
                             of signal held until it returns, both timeouts, host restart,
                             ``CTL_RUN`` low, the DVB-T sequence, reset in mid-sequence with
                             a decode in the first cycle after it
``ctl_gen_burst``            ``bol_ctl`` with ``bol_cell``: two bursts of six host
                             restarts 70 to 300 cycles apart, the first with two
                             ``CTL_RUN`` drops; every generation that has left RESTART
                             releases 6 P2 symbols of 853 carriers into the cell
                             mapper when it ends, oldest first, one carrier every
                             four cycles as the equalizer's slowest rate, with
                             ``csr_drained`` low until they are through; no cell of
                             an older generation may leave, no generation in flight
                             may be reused, RESTART must last until the drain and end
                             within 100 cycles of it, and AGC must follow each burst;
                             then a restart at 32K lock drains three symbols of
                             27,841 carriers at the same rate, and RESTART must last
                             longer than 262,144 cycles without firing the bound
                             checker (6 restart pulses, 4 generation steps, longest
                             RESTART 20,456 cycles in the bursts and 334,085 cycles
                             at 32K, no old cell)
``ctl_gen_burst_verilator``  the same in Verilator
``ctl_sequence_verilator``   the same in Verilator
``ctl_random_init``          the same from a random initial state of ``bol_ctl``
``ctl_acq_bounds``           eight failed CP sweeps restarting and seven not, a good sweep
                             clearing the count; windows with no CP result restarting
                             after 2^23 samples, a result starting the count again,
                             a good result in the last cycle of T2 WINDOWS entering
                             TRACK with no ``EV_LOSS`` and a failed one there restarting
                             with ``EV_LOSS``; ``gi_p1_slip`` restarting in WAIT_L1 and
                             WINDOWS and ignored at lock; a T2 collapse over eight symbols
                             with no P1 kept, a loss at the fourth symbol with valid CP
                             products after a T2 P1, a 16K schedule (first symbol with
                             products 41,344 samples after the decode clearing the
                             collapse with no loss, a loss at the fourth 16,512-sample
                             symbol when it stays), the count
                             cleared by a FEF P1 and by a ``gi_ev_p1_miss`` without a
                             frame start (with the freeze up to the next T2 P1), a loss
                             after 2^23 samples with no P1; with ``CFG_FEFINT`` 3 no lock
                             after a FEF P1 while ``gi_fef_ok`` is low and lock once it
                             is high; eight frame starts refused for the phase with a
                             lock timeout of two units and 40,000 cycles between frame
                             starts and no timeout, the ninth restarting with
                             ``EV_LOSS``, and the timeout still ending a wait with no
                             frame start; DVB-T WINDOWS with a good CP result every
                             100,000 cycles and ``gi_sp_ok`` low restarting with
                             ``EV_LOSS`` 2^23 samples after its entry, in the cycle
                             after the last one of WINDOWS and not before, where a
                             good CP result with ``gi_sp_ok`` high no longer stops
                             the restart; a good CP result with ``gi_sp_ok`` high
                             in the cycle before the 2^23-th sample, in that of the
                             2^23-th sample and in the last cycle of WINDOWS, each
                             entering TRACK with one ``EV_CP_FOUND`` and no
                             ``EV_LOSS``; WINDOWS left at a good CP result once
                             ``gi_sp_ok`` is high; a locked T2 channel that loses the signal and
                             takes a commit in RESTART, and a DVB-T commit loaded in
                             AGC, each left in WAIT_CFG and restarting with
                             ``EV_LOSS`` 2^23 samples later and not 1,000 before
===========================  ================================================================
