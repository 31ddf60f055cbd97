==========================================
bol_fft Transform Engine and Scheduler
==========================================

1 Function
==========

``bol_fft`` is the one transform engine of Bolero-DEMOD. It computes forward
and inverse transforms of 512 to ``MAX_FFT`` points for every channel, with a
block exponent per job, and schedules P1, data and CIR jobs earliest-deadline
first. Data and P1 jobs load from the channel's sample ring, CIR jobs from
``cl_*``. Every job unloads one bin per cycle on the broadcast bus ``fo_*``.

The unit consists of the scheduler ``bol_fft_sched`` and the engine
``bol_fft_core``. The engine holds two job slots, the executor, the load
sources and the ring overrun check. Its bank pipeline ``bol_fft_datapath``
generates the pass and unload addresses and holds the read and write stages,
the radix-2^2 butterfly (``bol_fft_bfly``, ``bol_fft_cmul``), the P1
rotator, the twiddle generators (``bol_fft_twiddle`` with the generated
``bol_fft_twiddle_rom``), the two bank sets (``bol_fft_banks``,
``bol_fft_mem``) and the unload output.

2 Interface
===========

The parameters are listed below.

=================  ========  ==========================================
Parameter          Range     Meaning
=================  ========  ==========================================
``NCH``            1 to 4    channels
``MAX_FFT_LOG2``   13 to 15  log2 of the largest transform
``TAG_W``          184       job tag width, ``JT_W``
``INDEX_W``        32        sample index width, ``SIDX_W``
``SAMPLE_W``       24        ring sample width, ``RING_W``
``DW``             16        mantissa width, ``FFT_W``
``BIN_W``          16        bin label width, ``K_W``
``EXPONENT_W``     6         block exponent width, ``EXP_W``
``CHANNEL_W``      2         channel number width, ``CH_W``
``STATUS_W``       64        status word width, ``STAT_W``
=================  ========  ==========================================

The ports are declared in the module headers, which cannot see the
localparams that ``bol_defs.vh`` defines inside the module body. The widths
of the ports therefore come from the width parameters above. The default of
``TAG_W`` is the named tag width of ``bol_ports.vh`` (architecture section
11.1), and the other defaults equal the shared values. A parent sets them
from ``bol_defs.vh``, and the lint of the shipped builds reports any width
that differs at a connection.

The ports follow section 11 of the architecture. Vectors place channel ``c``
at ``[c*W +: W]``.

=======================  ===  ====================  =============================================
Port                     Dir  Width                 Function
=======================  ===  ====================  =============================================
``p1_job_*``             in   NCH, NCH x JT_W       P1 requests (valid/ready, tag)
``dat_job_*``            in   NCH, NCH x JT_W       data requests
``cir_job_*``            in   NCH, NCH x JT_W       CIR requests
``p1_room`` etc.         in   NCH                   destination can take a whole job
``dat_empty``            in   NCH                   channel estimator delay empty
``dat_break``            out  NCH                   a data job with ``JT_DISC`` waits for ``dat_empty``
``ch_flush``             in   NCH                   remove queued jobs, abort the running one
``rr_req``, ``rr_sidx``  out  NCH, NCH x 32         ring read of four samples
``rr_p1``                out  NCH                   the ring read belongs to a P1 job
``rr_gnt``               in   NCH                   ring read accepted
``rr_valid``, data       in   NCH, NCH x 96         ring data, ``RING_RR_LAT`` after the grant
``ring_widx``            in   NCH x 32              next ring write index
``cl_*``                 i/o  NCH, NCH x 16 x 2     CIR source samples (valid/ready)
``fo_valid``             out  1                     unload beat
``fo_k``                 out  16, signed            bin label, ``JT_K0`` plus the beat count
``fo_re``, ``fo_im``     out  16, signed            mantissa
``fo_exp``               out  6, signed             block exponent of the job
``fo_first``, ``last``   out  1                     first and last beat of the job
``fo_tag``               out  JT_W                  job tag
``fo_drop_valid``/tag    out  1, JT_W               job dropped on ring overrun
``fft_ev_deadline``      out  1                     job completed after its deadline
``fft_ev_ch``            out  2                     channel of that job
``fft_stat``             out  64                    status word, section 8
=======================  ===  ====================  =============================================

3 Engine
========

3.1 Transform
-------------

The engine computes a decimation-in-frequency transform in place. For
``N = 2^L`` it runs ``ceil(L/2)`` passes of ``N/4`` cycles. Pass ``p`` of a
radix-4 stage takes the four samples ``b + q s`` (``q`` = 0 to 3) with stride
``s = 2^(L-2p-2)``, forms the radix-4 butterfly as two radix-2 stages with the
``-j`` folded in, and multiplies output ``q`` by ``W^(q n 4^p)``, where ``n``
is ``b mod s``. For odd ``L`` the last pass is radix-2 on address bit 0 and
takes the four consecutive samples ``4m`` to ``4m+3`` as two butterflies. The
output of bin ``k`` lies at the base-4 digit reversal of ``k`` (for odd ``L``,
the digit reversal of the low ``L-1`` bits with the top bit of ``k`` placed in
address bit 0).

An inverse job (kind CIR) swaps real and imaginary parts as it loads and as
it unloads, so the same datapath gives ``sum x[n] exp(+j 2 pi n k / N)``
without a ``1/N`` scale.

3.2 Banks
---------

Each bank set has four banks, and each bank is a pair of ``bol_ram_sp``
memories. A pass reads one memory of every pair and writes the other, so
every memory is read or written at most once a cycle. Address ``a`` lies in
word ``a >> 2`` of bank

* even ``L``: the sum of the base-4 digits of ``a``, modulo 4,
* odd ``L``: the sum of the base-4 digits of ``a >> 1`` plus ``2 a[0]``, modulo 4.

Every group of four accessed together (a radix-4 group, the radix-2 group
``4m`` to ``4m+3``, and the load group of four consecutive samples) then falls
into four distinct banks. The unload reads one word a cycle. The large set has
``MAX_FFT/4`` words a memory and serves jobs of 8K points or more. The small
set has 1,024 words a memory and serves jobs of 4K points or less, so a small
job runs between two passes of a large one while the large job's data stays
in place.

3.3 Pipeline
------------

A pass issues one group a cycle. The stages from issue to write are listed
below, nine cycles in all, after which the pass drains.

=====  ==============================================================
Cycle  Stage
=====  ==============================================================
0      group addresses, banks, words and twiddle indices computed
1      lane-to-bank routing, RAM read
2      RAM data routed back to lanes
3-4    radix-2 stages of the butterfly, ``-j`` folded in
5-7    complex multiply: products, sums with rounding, shift and saturate
8      write lanes registered
9      RAM write, block maximum updated
=====  ==============================================================

The twiddle generator takes four cycles from its index to its output, so the
index registered in cycle 1 meets the butterfly sums in cycle 5.

4 Block Floating Point and Fixed Point
======================================

Every word written in a pass (or load) is reduced to the bit length ``b`` of
its largest magnitude (one's complement for negative values). The next pass
shifts its products right by ``16 + s`` with ``s = G - 15 + b``, where the
growth allowance ``G`` is 3 for a radix-4 pass and 2 for a radix-2 pass, so no
output can exceed 16 bits. The shift may be negative down to ``s = -13``,
which restores precision after a low-level input. The job exponent starts at
0 (ring and CIR input taken as integers) or -3 (P1 rotator output) and adds
``s`` every pass. It is kept at or above -32, so it always fits ``fo_exp``.
The output satisfies ``X[k] = m[k] * 2^fo_exp``.

The quantization points are listed below. The transform figures of section 10
cover all of them together. No point was measured on its own.

=============================  =========  ==========================  ===========  ================================
Point                          Width      Rounding                    Saturation   Measured contribution
=============================  =========  ==========================  ===========  ================================
ring sample into memory        16 x 2     none (12-bit integer)       none         exact
CIR sample into memory         16 x 2     none                        none         exact
P1 phase                       15 bits    round to 2^-15 turn         wraps        with P1 figure, ``fft_sqnr_1k``
P1 rotator output              16 x 2     half up, 3 fraction bits    yes, unused  with P1 figure, ``fft_sqnr_1k``
twiddle tables                 17, Q1.16  nearest                     none         not measured
twiddle product                18, Q1.16  half up                     none         not measured
butterfly sums                 18 x 2     none                        none         exact
twiddle multiply and shift     16 x 2     half up at ``16 + s``       yes, unused  transform figures, section 10
block exponent                 6, signed  none                        floor -32    exact
=============================  =========  ==========================  ===========  ================================

5 Twiddle Tables
================

The twiddle ``exp(-j 2 pi t / 32768)`` is folded to the first octant and
formed as the product of a coarse table (65 angles 64 steps apart) and a fine
table (64 single-step angles), each of 17-bit unsigned cosine and sine, about
2,200 bits a table. One table pair serves every ``MAX_FFT``, because the index
is always in 32,768ths of a turn. ``rtl/fft/gen_twiddle_rom.py`` writes
``bol_fft_twiddle_rom.v``. The P1 rotator takes its factors from the first
twiddle generator, which is free during a load.

6 Loads and Unload
==================

A data job reads four consecutive samples a cycle from ``JT_WSTART``. A P1
job reads the ring four samples at a time into a four-word buffer and passes
one sample a cycle through the rotator, which multiplies sample ``n`` by
``exp(-j 2 pi JT_FRAC n / 2^25)`` from a 25-bit phase accumulator. A CIR job
takes ``2^JT_LOG2`` samples from ``cl_*`` at one a cycle.

The unload reads ``JT_NOUT`` bins from ``JT_BIN0`` upward modulo ``N``, one a
cycle without a gap unless a small job cuts in at a 1,024-bin boundary. Beats
of two jobs never mix inside a 1,024-bin block.

7 Scheduler
===========

7.1 Queue and deadlines
-----------------------

The queue has one entry for every channel and kind. A request is accepted
when its entry is free, and its deadline is the accept cycle plus
``JT_BUDGET``. The channel and kind fields of the tag are set from the port.
Deadlines compare modulo 2^32. The entry stores its accept cycle beside the
tag, and the deadline is summed from these two registers, so no adder
starts at the request port. The scan reduces the accept cycle, the budget
and the offer's deadline in carry-save form, so its compare takes a single
carry chain.

A scan visits one entry a cycle and keeps an offer for each slot, the
earliest deadline among the eligible entries of the slot's class that it has
seen. An entry is eligible when the room bit of its destination is high, its
channel is not being flushed, and no job of the same channel and kind
occupies a slot, so jobs of one channel and kind never overtake each other.
The room bit of a data job whose tag carries ``JT_DISC`` is ``dat_empty``
instead of ``dat_room``. While such a job is queued and no data job of its
channel occupies a slot, the registered ``dat_break`` of the channel is high
(bol_chest Channel Estimator and Data Delay, section 3.6).
Jobs of 4K points or less (P1 jobs always) form the small class and go to the
small slot, larger jobs go to the large slot.

The offer is checked against its entry in every cycle and is dropped when the
entry is no longer eligible or no longer of the slot's class. A flush, a launch
or a new request therefore never leaves an offer that names another job or an
empty entry. A free slot launches its offer. A free slot without a valid offer
launches the lowest-numbered eligible entry of its class, so a slot never
stays idle while a job of its class is eligible. At most one job is launched
a cycle, and the small slot goes first when both could launch.

7.2 Preemption
--------------

The engine runs one segment at a time: a load of up to 1,024 samples, one
pass, or an unload of up to 1,024 bins. At every segment boundary the small
slot is served first. While a small job is queued and eligible, the large job
also stops at its next boundary and the engine waits for the launch, so a
chain of small jobs waits for at most one large pass in all. The large job
keeps its position, exponent and destination state and resumes afterwards.
Consecutive segments of the same job follow without a gap.

7.3 Drops, flush and deadline events
------------------------------------

While a ring job loads, including while it is preempted, the engine compares
``ring_widx`` with the next sample to be read. When the write index is
within 64 samples of overwriting it (``2 * MAX_FFT - 64`` ahead), the job is
dropped, ``fo_drop_valid`` pulses with its tag and the drop is counted.

A ``ch_flush[c]`` pulse clears the channel's queue entries and aborts its jobs
in either slot, including a launch in flight. An aborted job stops loading at
once and unloads no beat after the cycle that follows the pulse.

A job completes when its last beat has left. A completion after the deadline
pulses ``fft_ev_deadline`` with ``fft_ev_ch`` and is counted.

8 Status Word
=============

The fields of ``fft_stat`` are listed below. The counters wrap.

=========  ==================================================
Bits       Field
=========  ==================================================
15:0       jobs completed after their deadline
31:16      jobs dropped on ring overrun
47:32      jobs completed
48         engine running a segment
49         large slot busy
50         small slot busy
51         zero
55:52      queued jobs
63:56      zero
=========  ==================================================

9 Assertions
============

The checker ``fft_chk`` is bound to ``bol_fft``. Its assertions are listed
below.

=================  ===============================================================
Assertion          Condition
=================  ===============================================================
``a_read_banks``   no two read lanes in one bank in a cycle
``a_write_banks``  no two write lanes in one bank in a cycle
``a_read_write``   no memory read and written in one cycle
``a_launch_room``  a job is launched only when its destination room bit was high
``a_launch_size``  a data or CIR job is of 512 to ``MAX_FFT`` points
``a_deadline``     no deadline event while ``+fft_all_ready`` is given
``a_first``        every unload beat after the first belongs to an open job
``a_ring_hold``    a ring request holds with its index until granted, unless aborted
=================  ===============================================================

10 Verification
===============

10.1 Testbench
--------------

``dv/unit/fft/tb_fft.sv`` drives the unit from a job list written by
``dv/unit/fft/run.py``, models the ring port (grant withheld at random, and in
a cycle where the ring writes, data two cycles after the grant) and the CIR
source, and logs every accept, launch, beat, drop and deadline event. The
script computes every expected transform with numpy.fft on the same integers
the testbench fed and checks values, bin labels, framing, per-channel order,
loss and duplication, and deadlines. Every run has a cycle watchdog and a fixed
seed. The tests are listed below.

==============================  ====================================================================
Test                            Content
==============================  ====================================================================
``fft_sqnr_1k`` to ``_32k``      transform accuracy of one size, forward and inverse
``fft_sqnr_1k_verilator``       ``fft_sqnr_1k`` built in Verilator
``fft_sqnr_1k_random_init``     ``fft_sqnr_1k`` from a random initial state of ``bol_fft``
``fft_cycles``                  one job at a time, every size, unload counts of the architecture
``fft_sched_4x32k``             ``NCH`` = 4 at 32K, windows closing together, three symbols
``fft_sched_32k_3x1k``          one channel at 32K beside three at 1K
``fft_sched_mixed``             2K, 8K, 16K and 32K channels
``fft_backpressure``            room low 50 %, ring grant withheld 40 %, CIR source idle 30 %
``fft_flush``                   ``ch_flush`` in the passes of one 8K job and the unload of another
``fft_reset``                   reset 9,000 cycles into an 8K job, request in the first cycle after
``fft_drop``                    a window already overwritten in the ring
``fft_plant_bank``              deliberate test bug in a copy: bank mapping broken, checker fires
``fft_plant_room``              deliberate test bug in a copy: room ignored, checker fires
==============================  ====================================================================

Each SQNR test runs at ``NCH`` = 4. Its forward jobs take full-scale,
low-level (plus or minus 16) and OFDM-like ring input, and its inverse jobs
full-scale, low-level and pilot-like CIR input. The windows wrap the ring end,
and the 1K test adds a P1 job with a fractional offset.

The scheduling tests run at 12 MS/s with the shortest guard (``N/128``), a
data job and a CIR job of half the size for every symbol and one P1 job a
channel, and all outputs ready. They are shortened to three 32K symbols a
channel (``fft_sched_4x32k``) or to one 32K symbol with the smaller channels
running until its CIR job is done. ``fft_backpressure``, ``fft_flush`` and
``fft_reset`` run at ``NCH`` = 2, where deadlines are not enforced because
room is withheld.

10.2 Results
------------

The transform SQNR against numpy.fft is given below, the lowest of the three
inputs of each direction, against a target of 55 dB.

=====  ============  ============  ========================
Size   Forward (dB)  Inverse (dB)  Test
=====  ============  ============  ========================
1K     66.4          67.6          ``fft_sqnr_1k``
2K     65.4          64.7          ``fft_sqnr_2k``
4K     63.6          63.1          ``fft_sqnr_4k``
8K     63.4          63.5          ``fft_sqnr_8k``
16K    62.4          62.3          ``fft_sqnr_16k``
32K    60.6          62.7          ``fft_sqnr_32k``
=====  ============  ============  ========================

The 1K P1 job with its rotator gives 67.4 dB (``fft_sqnr_1k``).

The cycles from launch to the last beat are given below beside the
architecture's count (load, passes of ``N/4 + 32`` cycles, unload), all
measured by ``fft_cycles``.

=====================  ========  ============
Job                    Cycles    Architecture
=====================  ========  ============
1K data, forward       2,461     2,549
2K data, forward       5,380     5,481
4K data, forward       10,684    10,769
8K data, forward       23,351    23,425
16K data, forward      46,614    46,625
32K data, forward      101,919   101,825
512 CIR, inverse       1,726     1,824
16K CIR, inverse       61,524    61,664
1K P1, forward         3,401     3,488
=====================  ========  ============

A 32K job takes 94 cycles more than the table, because each of its 32 load
segments ends with a drain of about three cycles.

No deadline was missed in the scheduling tests. The least slack left at
completion was 40.9 % of the budget in ``fft_sched_4x32k``, 53.8 % in
``fft_sched_32k_3x1k`` and 39.9 % in ``fft_sched_mixed``. Every job of these
tests was checked at 61.9 dB or better.

11 Limitations
==============

* A small job preempts the large one whatever their deadlines. Earliest
  deadline first applies within each slot.
* Earliest deadline first holds among the jobs that wait while their slot is
  busy. A job that becomes eligible while its slot is idle and holds no offer
  is launched at once, before the scan has compared it with jobs that became
  eligible in the same few cycles.
* Only one small job is in the engine at a time, and a job of 4K or less
  always uses the small set even when the large set is idle.
* A second request of the same channel and kind waits at the requester. Its
  deadline starts when it is accepted.
* ``JT_LOG2`` is not range-checked in the RTL. Sizes below 512 points or
  above ``MAX_FFT`` give wrong results, and ``a_launch_size`` flags them in
  simulation.
* Timing was checked by a layout of the release build (``NCH`` = 1, 8K,
  ``make pnr-unit UNIT=fft``), which meets the 2.5 ns clock at both
  corners with 398 ps to spare at the slow one. The longest paths are the
  rounding sums of the complex multiply. The full size (``NCH`` = 2, 32K)
  was synthesized but not laid out.
* The small set uses 1,024-word memories, which the RAM wrapper places on
  2,048-word macros.
