=====================
Formal Verification
=====================

1 Method
========

Each proof target has a harness in ``dv/formal`` that instantiates the RTL
unchanged, drives its inputs from the solver and checks immediate assertions
every cycle. Assumptions in the harness limit the inputs to what the
surrounding design can produce, and each one is listed with its unit below.
Every harness starts in reset, and the reset may be asserted again at any
later cycle unless stated otherwise. Properties about data use a small
reference model in the harness (counters, a queue or one watched slot chosen
by the solver and then held), so the proof covers every data value.

SymbiYosys runs the proofs, with Yosys reading the sources through
``read_slang``. A proof is unbounded when k-induction closes (smtbmc with
yices or bitwuzla). Helper assertions, marked as such in the harnesses, make
the induction close and are proved along with the properties. A bounded
check (mode ``bmc``) only shows that no failure exists up to its depth. Every
proof file also has a cover task that reaches the interesting cases, to show
that the assumptions leave the properties something to check.

Every property is also written as a concurrent assertion in a bound checker
(``bol_fv_*_sva.sv``) and run in the simulator on a short random testbench
(``tb_fv_*.sv``). The checkers use the same names as the harness assertions.

2 Running the Proofs
====================

``python3 dv/formal/run.py`` runs every proof, three at a time, with work
directories under ``build/formal``. It prints one line per proof with its
status, mode, engine, depth and time, and exits with a non-zero status unless
every proof reports PASS. FAIL, UNKNOWN (an induction that did not close),
ERROR, a missing status file and a time-out of 240 s are failures.
``--proof NAME`` runs one proof. The whole run takes about 35 s of wall time
on three cores.

The tests in ``dv/unit/formal/tests.txt`` are listed below.

=============================  ==========================================================
Test                           Runs
=============================  ==========================================================
formal_sby                     every proof, through ``dv/formal/run.py``
formal_sva_cell_mux            mux checker, ``NCH`` = 4, 20,000 cycles, one mid-run reset
formal_sva_cell_mux_nch2       mux checker, ``NCH`` = 2
formal_sva_adc_fifo            FIFO checker, 48 and 400 MHz clocks with jitter, resets of
                               either side, reader speeds from 1 % to 100 %, nothing
                               offered once an ADC reset has been low at three core edges
formal_sva_csr_banks           bank checkers, ``NCH`` = 2, 6,000 APB writes and commits
formal_sva_fft_sched           scheduler checker, room bits steady while an entry is queued
formal_sva_fft_sched_toggle    scheduler checker, room bits changing every cycle
formal_sva_gi_ring             ring checker, ``MAX_FFT_LOG2`` = 6
=============================  ==========================================================

3 Output Mux
============

``bol_cell_mux`` is proved at ``NCH`` = 2 and 4 (tasks ``nch2`` and ``nch4`` of
``cell_mux.sby``), both ports at once. A source holds its beat, payload and
``in_l1`` until the beat is taken. The sinks are free. The table below lists
the properties. All were proved by k-induction at depth 4 with smtbmc and
yices, at both sizes.

==========================  ================  =============================================
Property                    Kind              Statement
==========================  ================  =============================================
take_only_offered           safety            ``in_ready`` is high only for a channel
                                              offering a beat
one_take_cell, one_take_l1  safety            at most one beat is taken per port and cycle
cell_payload, l1_payload    safety            the output register holds the beat taken,
                                              with its channel in ``tid``
cell_count, l1_count        safety            per channel and port, beats taken equal beats
                                              delivered plus the one held (nothing lost or
                                              duplicated)
cell_order, l1_order        safety            the k-th beat of a channel leaving a port is
                                              the k-th one taken for that port
cell_hold, l1_hold          safety            TVALID without TREADY keeps TVALID and the
                                              payload
fairness                    bounded liveness  a waiting channel sees at most ``NCH`` - 1
                                              grants to other channels on its port
==========================  ================  =============================================

The fairness bound is reached (cover ``longest_wait``), so it is tight. The
checker adds ``cell_no_overwrite`` and ``cell_no_repeat`` (and the L1 pair),
the cycle-level form of the count property.

4 ADC Clock-Crossing FIFO
=========================

``bol_adc_fifo`` is proved with ``DATA_W`` = 4 and ``ADDR_W`` = 2 (four words)
in ``adc_fifo.sby``. Both clocks and both resets are free inputs in a
multiclock model, so any order and spacing of edges is covered. The reference
queue records every write-side push (``wr_push``) and is cleared by the core
reset. While the read side is closed for an ADC reset, the reference discards
every word up to the write pointer that the read side sees, the same jump its
read pointer makes, so the flush itself is taken from the design. The
properties below were proved by k-induction at depth 8 with smtbmc and yices.

============  ================  ==========================================================
Property      Kind              Statement
============  ================  ==========================================================
reset_quiet   safety            ``rd_valid`` is low while the core reset is asserted or
                                the read side is closed
no_extra      safety            a word is offered only when the reference holds one
                                (nothing duplicated, nothing from before a reset)
in_order      safety            the word offered is the oldest pushed and not yet read
no_overrun    safety            the write side never holds more than the FIFO depth, so
                                no pushed word is overwritten
offered       bounded liveness  a word held for three read-clock edges is offered while
                                the read side is open and has not taken an ADC reset
drop_kept     safety            the write-side drop count equals a reference of every
                                ``wr_drop`` that only the core reset clears, so an ADC
                                reset neither loses nor adds a drop
============  ================  ==========================================================

The synchronizers are modelled as plain flops. Metastability, and so a gray
pointer sampled in the middle of a change, is not modelled. The crossing of
the drop count to the core side (``rd_drops``) and ``rd_arrival`` were not
proved. The cover task reaches a drop that the core side has not yet seen
when an ADC reset is asserted (``drop_at_reset``), and the ``adc_fifo``
simulation checks that such drops are counted.

5 Configuration Banks
=====================

``bol_csr`` is proved at ``NCH`` = 2 (``csr_banks.sby``), so the refusal is
checked at the APB port and the bank rules in both channel instances. All
inputs are free. A bank counts as in use when it is current, or when it is
the other bank and the channel's busy flag (``other_busy_q``, shown in the
channel state word) is set. The properties below were proved by k-induction
at depth 2 with smtbmc and bitwuzla.

================  ================  ========================================================
Property          Kind              Statement
================  ================  ========================================================
current_stable    safety            the current bank never changes, a switch included
busy_stable       safety            the other bank never changes while it is busy
pending_frozen    safety            the pending copy never changes while a commit is
                                    outstanding
load_whole        safety            a bank that changes receives the whole pending copy of
                                    the cycle before, and becomes current
switch_*          safety            ``csr_cfg_cur`` switches only with ``csr_cfg_loaded``,
                                    to a bank that was free, after a commit, holding the
                                    committed copy
loaded_switch     safety            ``csr_cfg_loaded`` never pulses without a switch
load_progress     bounded liveness  a commit with a free bank loads one cycle after
                                    ``gi_frame_start`` or while ``ctl_acq`` is high
refused           safety            a pending-register write while a commit is outstanding
                                    ends with ``pslverr``
================  ================  ========================================================

The proof takes the busy flag as given. Whether the flag is cleared only
after the last frame using the bank has left depends on ``bol_cell`` and was
not proved. The RTL clears the flag only on a rising ``ctl_acq`` or a
frame-done pulse, so a second commit while ``ctl_acq`` stays high waits for
one of them. This was read from the RTL and not checked.

6 FFT Scheduler
===============

``bol_fft_sched`` is checked at ``NCH`` = 2 (``fft_sched.sby``). The harness
watches one channel and kind chosen by the solver. Requests carry the size,
the budget and a 4-bit job number, and every other tag bit is zero, because
the queue stores the tag as one word. The engine is free except that it
finishes only a job it was given. The script flattens the design and maps its
memories to flops before the proof, because the memories are written from a
loop.
The properties and their results are listed below.

===============  ================  =========================================  ==============
Property         Kind              Statement                                  Result
===============  ================  =========================================  ==============
launch_queued    safety            a launch of the channel and kind follows   proved, k = 6
                                   an accepted request (nothing duplicated)
launch_in_order  safety            the launched tag is the oldest accepted    proved, k = 6
                                   one of its channel and kind, whole
no_overtake      safety            no launch while a job of the same channel  proved, k = 6
                                   and kind is in a slot
queue_bound      safety            at most one job of a channel and kind      proved, k = 6
                                   waits beside one in flight
kept             safety            an accepted job stays queued or in flight  proved, k = 6
                                   until launched or flushed (nothing lost)
started_in_time  bounded liveness  an eligible job beside its free slot       passed, see
                                   starts within 2 cycles                     below
slot_class       safety            a job is launched into the slot of its     passed, bounded
                                   size class                                 at depth 24
===============  ================  =========================================  ==============

The safety properties are in task ``safety`` (smtbmc, yices). The wait bound
is 2 cycles. A cover reaches a wait of 2 cycles, and a wait of 3 cannot be
reached. It is checked twice. Task ``wait`` leaves the inputs free (bounded,
depth 20), and task ``wait_steady`` assumes that no room bit falls while its
entry is queued and that no channel is flushed (k-induction, depth 26). Both
pass. Task ``slot_class`` is bounded at depth 24 and passes. The faults these
properties found first are described in section 9.

7 Ring Read Port
================

``bol_gi_ring`` is proved with ``MAX_FFT_LOG2`` = 4 (``gi_ring.sby``), which
gives a ring of 32 samples and banks of 8 words held in the flop model of
``bol_ram_sp``. The harness watches one ring slot chosen by the solver. All
inputs are free. The properties below were proved by k-induction at depth 4
with smtbmc and yices.

============================  ==========  =================================================
Property                      Kind        Statement
============================  ==========  =================================================
mr_no_write, rr_no_write      safety      no grant in a write cycle
one_read                      safety      at most one read granted per cycle
mr_latency, rr_latency        safety      ``*_valid`` is high exactly ``RING_RD_LAT``
                                          cycles after each grant, and at no other time
mr_sample, rr_sample          safety      each sample returned is the last one written at
                                          its index, in its lane, from any start index
============================  ==========  =================================================

8 Checks in Simulation
======================

The concurrent forms ran in every ``formal_sva_*`` test, and all passed. The
scheduler's ``started_in_time`` is written as an implication that fails when a
wait reaches ``N + 1`` cycles. A form with ``not`` is strong, so a run that
ends during a wait would count as a failure although both forms fail on the
same cycles of a complete run. The tests print TEST PASSED at the end of the run, and a
failing assertion makes the simulator's exit status non-zero, so a test
passes only with both.

9 Faults Found and Fixed
========================

The scheduler faults below were found by the first runs of these proofs. The
scheduler now keeps one offer per slot, checks it against its entry in every
cycle, and falls back to the lowest eligible entry of the slot's class, and
all scheduler properties pass. The cases are kept because each one is a
counterexample that the proofs now exclude.

9.1 Stale offer after lost eligibility
--------------------------------------

``started_in_time`` (task ``wait``) fails at step 17. The watched P1 job is
eligible and the small slot is free from cycle 3. At the end of a round the
small slot is offered an earlier-deadline entry whose room bit fell after it
was scanned, so nothing is launched and the offer stays until the next round
ends. Repeating this keeps a free slot idle while another job waits, without
limit. The unit is ``bol_fft_sched``.

9.2 Stale offer after a launch
------------------------------

``started_in_time`` (task ``wait_steady``) fails at step 21, with steady room
bits and no flush. A CIR job of channel 0 is launched into the large slot in
the cycle the scan reads its entry, so the scan records the entry again. A new
request refills the entry before the round ends (the engine finished the
first job quickly), and the new job, a small one, is the earliest in the small
class. At the end of the round both slots are offered that entry. The large
slot takes the new small job, and the small-slot offer then names an empty
entry, so the watched P1 job waits beside a free small slot for 13 cycles.
The unit is ``bol_fft_sched``.

9.3 Job launched into the wrong slot
------------------------------------

``slot_class`` fails at step 8 in task ``slot_class`` and in both scheduler
simulation tests. A small data job of channel 1 is scanned into the small
class. A flush of channel 1 clears the entry, and a request for a job larger
than 4K points refills it within the same round. At the end of the round the
small slot is offered the entry by number, the new job is eligible, and it is
launched into the small slot. The same path in the other direction puts a
small job into the large slot (seen in the trace of 9.2). The offer is made by
entry number, and neither a flush, a launch nor a new request clears it. The
unit is ``bol_fft_sched``.

10 Not Proved
=============

The following were not proved, for the reasons given:

* The ADC FIFO was not proved at its shipped depth or width, and
  metastability was not modelled (section 4). That no word written before
  an ADC reset is offered after the read side opens again, and that the ADC
  reset changes no output to the core side and no drop enable between two
  edges of their clocks, were not proved. The ``adc_fifo`` and
  ``adc_fifo_rst_edge`` simulations check them.
* The bank busy flag was taken from the design, not derived from frames in
  flight (section 5).
* The scheduler tags were narrowed to the size, budget and a job number, and
  the free-input wait bound is bounded at depth 20.
* The scheduler was not checked at ``NCH`` = 4, and preemption between
  segments, inside ``bol_fft_core``, was not covered.
* Abc PDR was tried on the FIFO and on the steady wait. It proved the FIFO in
  about 200 s, which k-induction replaced, and did not finish on the steady
  wait within 100 s.
