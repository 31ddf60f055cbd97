===================================
Bolero-DEMOD Implementation
===================================

1 Flow
======

The design is implemented on the ASAP7 reference flow with a 400 MHz core
clock and a 48 MHz clock for each ADC. Synthesis maps the RTL onto the
regular-threshold cells at the slow corner (SS, 0.63 V, 100 C) and takes
the RAM macros ``fakeram7_2048x39`` and ``fakeram7_256x32`` as black boxes
from their Liberty models. The behavioural models in ``rtl/macros`` are
used in simulation only. Layout runs the stock OpenROAD-flow-scripts at the
slow (WC) and fast (BC) corners, and an equivalence check compares each
routed netlist with its RTL. The tool that runs each step, its version and
its commands are given in ``tools/README.rst``.

The make targets are listed below. Every figure in this document names the
target that measured it.

=====================  ========================================================
Target                 What it does
=====================  ========================================================
``synth-unit UNIT=u``  synthesis and timing of ``bol_u`` at full size, slow corner
``synth-units``        ``synth-unit`` for every unit whose file list exists
``synth``              synthesis and timing of ``bol_demod`` at full size
``pnr-unit UNIT=u``    synthesis, layout, corner checks and equivalence of ``bol_u``
``pnr``                ``pnr-unit`` for each unit of the release build
=====================  ========================================================

Full size is ``NCH = 2``, ``MAX_FFT_LOG2 = 15`` and ``ADC_W = 12``. The
release build for layout is ``NCH = 1`` and ``MAX_FFT_LOG2 = 13``. A unit
gets only the parameters that its top module declares.

2 Layout Build
==============

The release build is laid out unit by unit, because the whole block is far
past 40,000 cells (856,939 at full size, section 4.1). Each unit is
synthesized again with the release parameters and laid out whole, also
where it alone is past 40,000 cells. Every unit shares one configuration
(``syn/config.mk``, with ``UNIT`` naming the unit) and one constraint file
(``syn/bol_demod.sdc``). The top module, which holds the core reset
synchronizer and the wiring between units, is not laid out on its own.
The settings that differ from the platform's defaults are given below.

=========================  =====================================  ======================================
Variable                   Value                                  Reason
=========================  =====================================  ======================================
``CORNER``, ``CORNERS``    ``WC``, ``WC BC``                      setup and hold at both corners
``WC_LIB_FILES``           cell libraries and macros              macros have one Liberty model
``BC_LIB_FILES``           cell libraries and macros              as above
``ADDITIONAL_LEFS/LIBS``   the two fakeram macros                 RAM wrapper targets
``MACRO_PLACE_HALO``       ``2 2``                                room for the macro pins
``GDS_ALLOW_EMPTY``        ``fake.*``                             macros have no layout
``CORE_UTILIZATION``       45, 12 for ``bol_cell``                room for repair buffers, section 4.4
``PLACE_DENSITY``          0.60                                   as above
``PLACE_PINS_ARGS``        every track                            units carry 1,024-bit control vectors
``PRE_CTS_TCL``            ``syn/time_resets.tcl``                see section 3.4
=========================  =====================================  ======================================

A layout passes when every check of ``syn/signoff.tcl`` passes and the
equivalence check proves the routed netlist equal to the RTL. The checks
are setup and hold slack of at least 0 ps at each corner, no signal net of
two or more pins without wires, and no violation in the router's DRC
report.

3 Constraints
=============

3.1 Clocks
----------

The clocks are listed below. The ADC clocks are named ``adc_clk0`` to
``adc_clk3`` by channel, on ``adc_clk`` of a unit or ``adc_clk[c]`` of the
top level.

==============  ============  ==========  ============================================
Clock           Port          Period      Uncertainty
==============  ============  ==========  ============================================
``clk``         ``clk``       2,500 ps    50 ps setup, 10 ps hold
``adc_clkN``    ``adc_clk``   20,833 ps   50 ps setup, 10 ps hold
==============  ============  ==========  ============================================

The setup uncertainty covers clock jitter and the skew that the ideal clocks
of synthesis do not show. It tightens the clock and is not taken off at any
stage.

3.2 Port Delays
---------------

Every port other than a clock has a minimum and a maximum delay. The ADC
samples and ADC resets are timed to their own channel's clock, and every
other port to ``clk``. The delays are shares of the period of that clock.

A core port of a unit is driven or captured by a neighbouring unit, whose
registers are clocked one insertion delay of the block's tree after the edge
at the ``clk`` port. The core port delays therefore count from the clock's
arrival at one register clock pin of the unit (``-reference_pin``, the first
register clock pin by name). While clocks are ideal that arrival is the port
edge. Once the tree is built it is that leaf's propagated latency at each
corner, so launch and capture at a port see the same tree, as they do in the
assembled block. The skew between the reference leaf and the other leaves of
the unit is not modelled beyond the clock uncertainty. The ADC ports are
driven from outside the block and stay timed to their clock port.

=============  ===========  ==============  ==============  ========================================
Ports          Delay        Share           Core clock      Reason
=============  ===========  ==============  ==============  ========================================
inputs         maximum      30 %            750 ps          the driving unit's logic and wire
inputs         minimum      2 %             50 ps           fastest clock-to-output of a driver
outputs        maximum      30 %            750 ps          the receiving unit's logic and setup
outputs        minimum      -2 %            -50 ps          hold time of the receiver
=============  ===========  ==============  ==============  ========================================

On the ADC clock the same shares give 6,250 ps and 417 ps for the samples.
Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs carry 4 fF.

3.3 Clock Crossings
-------------------

Each ADC domain reaches the core only through its FIFO in ``bol_adc``,
whose Gray-coded pointers pass two-flop synchronizers. The paths between an
ADC clock and ``clk`` are limited to one core period in both directions,
which bounds the skew between the bits of a pointer and the settling of the
FIFO word that it points at. Hold is not checked between these clocks,
because they are unrelated.

3.4 Resets
----------

Paths to asynchronous set and reset pins are cut in synthesis and up to
placement, because the reset nets are unbuffered until placement repairs
them. Before the clock tree is built, ``syn/time_resets.tcl`` takes the cut
back, so recovery and removal are timed and repaired from then on and are
part of the final checks. The reset ports keep their delays of section 3.2
at every stage.

The flops of a reset synchronizer take their reset asynchronously and
release it through their own two stages, so their reset pins are never
timed. They are found by instance name, which must begin with ``u_rst_``
(``u_rst_sync`` at the top level, ``u_rst_wr`` and ``u_rst_rd`` in the ADC
FIFO). The hook sets this exception again after lifting the broad cut,
because the timer merges the two while both stand.

4 Results
=========

4.1 Top Level
-------------

The whole block was synthesized at full size and the slow corner with
``make synth``. The table gives the figures of the run on the RTL of the
release before this one. The foretold slack and the slack before repair are
explained in section 4.2. A later run of ``make synth`` on the RTL with
the guard search at lags around ``N`` (commit d183da6, before the
resampler's restart test and the last documents of this release) gave
1,114,207 cells, 248,955 registers, 1,345,935 um2, a foretold slack of 31 ps
and -405.6 ps before repair, on the guard metric of ``bol_gi`` (``ev_h_q``
to ``ev_now_ok_q``). Its per-path figures
were not worked into the sections below.

==========================  ===================
Quantity                    Value
==========================  ===================
cells                       983,167
registers                   218,405
area                        1,204,422 um2
RAM macros                  314 ``fakeram7_2048x39``, 2 ``fakeram7_256x32``
macro area                  1,053,799 um2
foretold slack              20 ps
slack before repair         -293 ps
ends with negative slack    over 500
==========================  ===================

At the top level the control fields come from the registers of
``bol_csr``, so the paths of section 4.3 that start at ``ctl_vec`` start
at ``u_csr.g_ch[c].u_chan.ctl_q`` instead. The earlier run of this target
missed by 433 ps before repair in the guard-interval correlator
(``c2_h_q`` to ``c3_ax_q``), by 343 ps in the CSI rounding of ``bol_eq_nv``
and by 264 ps at the MISO class flag of the delay spread (``parity_q``). The
correlator and the delay spread have since been pipelined (``bol_gi_metric_corr``
and ``bol_chest_spread``, sections 4.2 and 4.3). In this run their worst paths
start at ``u_corr.c3a_h_q`` (-116 ps) and ``u_spread.pair_re_q`` (-114 ps),
and the worst path of ``bol_eq_nv`` runs from ``u_recip_nv.t2_s6`` to
``recip`` (-103 ps). The worst path before
repair runs in the gain multiply of ``bol_ctl``
(``g_ch[1].u_ctl.mul_shift_q`` to ``mul_acc_q``, -293 ps, 43 levels,
``bol_ctl.v`` line 286), followed by the data-delay write data of
``bol_chest`` (-251 ps), the FLL gain of ``bol_trk``
(``u_trk.fll_ki`` to ``u_loop.int_f_q``, -246 ps), the evaluation of
``bol_gi_metric`` (``ev_h_q`` to ``ev_now_ok_q``, -244 ps) and the complex
multiply of ``bol_fft`` (-232 ps). The write data of the data delay in ``bol_chest``
(``u_unload.dd_wdata``) drives 57 macro pins per bit, which synthesis
leaves to layout to buffer.

4.2 Unit Synthesis
------------------

The units were synthesized at full size and the slow corner with
``make synth-unit UNIT=<unit>``. The table gives cells, registers and area,
then two setup slacks. The foretold slack is what synthesis expects after
layout, with wires estimated from the area, the clock tree and repair
counted. The slack before repair is that of the timing report on the
netlist, with ideal clocks, wires estimated by fan-out and no repair. The
target passes or fails by the foretold slack. The last column counts the
ends with negative slack before repair.

=========  ========  =========  ===========  ==========  =============  ========
Unit       Cells     Registers  Area (um2)   Foretold    Before repair  Negative
=========  ========  =========  ===========  ==========  =============  ========
bol_adc    13,015    2,251      2,000        32 ps       -193 ps        60
bol_rsmp   25,064    5,118      4,085        9 ps        -200 ps        71
bol_p1     45,452    8,816      20,603       37 ps       -314 ps        92
bol_gi     38,877    8,600      113,679      6 ps        -385 ps        over 500
bol_fft    38,442    6,549      139,663      11 ps       -423 ps        254
bol_trk    62,069    12,007     22,469       63 ps       -226 ps        132
bol_chest  223,274   57,771     279,235      42 ps       -250 ps        170
bol_eq     39,835    7,223      52,797       41 ps       -167 ps        272
bol_cell   4,860     1,204      7,429        357 ps      324 ps         0
bol_ctl    2,213     330        330          3 ps        -99 ps         30
bol_csr    15,062    3,213      2,221        1 ps        -70 ps         17
=========  ========  =========  ===========  ==========  =============  ========

The ``bol_eq`` row was measured again after the noise factors were added
(section 4.3 gives its worst paths). ``bol_eq`` has since been synthesized
without the rewrites that are hardest to prove (section 4.4). On commit
``54ca3fe`` the same target gave 48,692 cells, 8,129 registers, an area of
101,006 um2 in its summary, a foretold slack of 62 ps and -282 ps before
repair at 382 ends. With those rewrites (``make synth-unit UNIT=eq
SYN_OPTIONS_eq=``) it gave 48,784 cells, 54 ps and -282 ps at 304 ends. The ``bol_gi`` and ``bol_chest`` rows were
measured again after the sliding sums of the guard-interval correlator and the
products of the delay spread were pipelined. ``bol_gi`` had grown since its
older row, and the same target on it before that pipelining foretold -166 ps,
with the sliding-sum update at -372 ps before repair. The same target run on ``bol_chest`` without MISO gave 214,909 cells,
55,660 registers, 277,789 um2 and a foretold slack of 6 ps, so MISO adds
8,086 cells, 2,042 registers and 1,405 um2 (0.5 %) and no RAM. The other
rows are older. On the RTL of this release ``bol_gi`` was synthesized
again with the same target in five runs, before and after its guard-search and
grid changes, and its foretold slack missed the clock by 186 to 291 ps, the
worst paths starting at the hypothesis words of the control vector, while
its layout meets setup at both corners (section 4.4). ``bol_cell`` gave a
foretold slack of 58 ps and -45 ps before repair at 184 ends, all on the
restart fan-out. Every other unit meets the clock by the foretold slack of
its row, most by less than 50 ps, and the foretold slack is no guarantee: an earlier release build of
``bol_fft`` was foretold to meet by 5 ps and missed by 6 ps after layout
(section 4.4). Several units changed after their run (the row select of the
RAM wrapper among them), so the figures are those of the RTL at the time of
the run. The area of ``bol_gi``, ``bol_fft`` and ``bol_chest`` is mostly RAM
macros. ``bol_chest`` also holds nine arrays of exactly 4,096 bits in flops
(the PN table and eight Wiener banks), about 37,000 of its registers,
because only arrays over 4,096 bits go to macros.

4.3 Paths With Least Margin
---------------------------

The ends with negative slack before repair are the ones that layout must
rescue, and they are to be fixed in the RTL first. They fall into two
groups.

- A control field (``ctl_vec``, ``cfg_banks``, ``paddr`` or a job tag)
  enters a wide adder, multiplier or shifter in the same cycle. The input
  delay of 750 ps leaves about 1,700 ps for 30 to 45 levels of logic. A
  register on the field inside the unit removes the path, and the field
  is static while the unit runs.
- A product or sum of 32 bits or more is formed in one stage. These need
  one more pipeline stage.

The worst path of each group, as measured by ``make synth-unit``, is listed
below, with the place in the RTL where its end register is written. A blank
depth was not read for that path. Line numbers are those of the RTL at the
time of the run.

=========  ==========================  ===================================  ========  =====  ====================================
Unit       Start                       End                                  Slack     Depth  RTL
=========  ==========================  ===================================  ========  =====  ====================================
bol_adc    ``ctl_vec[320]``            ``u_corr.dc_acc_q_q[38]``            -193 ps   43     ``bol_adc_corr.v`` lines 92 to 105
bol_adc    ``ctl_vec[325]``            ``u_corr.gain_acc_q[29]``            -166 ps   41     ``bol_adc_corr.v`` lines 185 to 202
bol_adc    ``ctl_vec[289]``            ``u_agc.tgt_sum_q[39]``              -85 ps           ``bol_adc_agc.v`` lines 82 to 86
bol_adc    ``u_agc.log_tgt_q[0]``      ``u_agc.gain_acc_q[16]``             -75 ps           ``bol_adc_agc.v`` lines 159 to 173
bol_rsmp   ``ctl_vec[65]``             ``freq_word_q[47]``                  -200 ps   42     ``bol_rsmp.v`` line 57
bol_rsmp   ``ctl_vec[128]``            ``tim_step_q[39]``                   -175 ps   36     ``bol_rsmp.v`` line 58
bol_rsmp   ``u_farrow.mu_q[2]``        ``u_farrow.prod_i[39]``              -133 ps   44     ``bol_rsmp_farrow.v``, ``prod_i``
bol_rsmp   ``u_farrow.horner_q[1]``    ``u_farrow.scaled_q[37]``            -118 ps   47     ``bol_rsmp_farrow.v``, ``scaled_q``
bol_rsmp   ``u_chfilt.pre_coef_b[1]``  ``u_chfilt.mul_bi[33]``              -109 ps   45     ``bol_rsmp_chfilt.v`` line 181
bol_p1     ``ctl_vec[386]``            ``u_dec.qual_rhs1[50]``              -314 ps   34     ``bol_p1_dec.v`` lines 531 to 532
bol_p1     ``ctl_vec[378]``            ``u_dec.lim_value[34]``              -197 ps   33     ``bol_p1_dec.v`` line 430
bol_p1     ``ctl_vec[370]``            ``u_peak.scan_limit[15]``            -104 ps          ``bol_p1_peak.v`` line 269
bol_p1     ``u_peak.div_rem[0]``       ``u_peak.div_rem[39]``               -63 ps           ``bol_p1_peak.v`` line 130
bol_gi     ``ctl_vec[258]``            ``u_win.budget_prod_q[30]``          -385 ps          ``bol_gi_win.v`` line 522
bol_gi     ``ctl_vec[528]``            ring macro ``addr_in[9]``            -261 ps   31     ``bol_gi_ring.v``
bol_gi     ``u_spphase.dst_q[0]``      ``u_spphase.rem_q[0]``               -203 ps          ``bol_gi_spphase.v``
bol_gi     ``u_corr.c2_h_q``           ``u_corr.acc_re_q``                  -160 ps          ``bol_gi_metric_corr.v`` line 364
bol_gi     ``u_corr.c4_hi_q``          ``u_corr.c5_mag_q``                  -135 ps          ``bol_gi_metric_corr.v`` line 463
bol_gi     ``u_corr.c3a_h_q``          ``u_corr.c4_whi_q``                  -115 ps          ``bol_gi_metric_corr.v`` line 435
bol_fft    ``u_bfly.b_im_s2[1][3]``    ``g_mul[1].u_cmul.ir_s1[34]``        -423 ps   44     ``bol_fft_cmul.v`` line 35
bol_fft    ``u_twiddle.w_im[1]``       ``g_mul[1].u_cmul.ii_s1[34]``        -296 ps   40     ``bol_fft_cmul.v`` line 33
bol_fft    ``u_twiddle.fine_cos_s2``   ``u_twiddle.cc_s3[32]``              -283 ps   42     ``bol_fft_twiddle.v`` line 68
bol_fft    ``u_sched.scan_idx``        ``u_sched.run_deadline``             -198 ps          ``bol_fft_sched.v``, scan of entries
bol_fft    ``cir_job_tag``             ``u_sched.q_deadline``               -176 ps          ``bol_fft_sched.v`` line 280
bol_trk    ``ctl_vec[772]``            ``u_cpe.blk_re_q[39]``               -226 ps   37     ``bol_trk_cpe.v`` line 380
bol_trk    ``fo_re[1]``                ``u_win.rr_w1[30]``                  -226 ps   33     ``bol_trk_win.v`` lines 43 to 56
bol_trk    ``ctl_vec[754]``            ``u_loop.int_t_q[46]``               -220 ps   36     ``bol_trk_loop.v`` lines 475 to 476
bol_trk    ``u_loop.pden_q``           ``u_loop.div_den``                   -85 ps           ``bol_trk_loop.v``, ``div_den``
bol_chest  ``u_unload.dd_wdata[0]``    ``u_unload.dd_wdata[0]``             -251 ps   3      ``bol_chest_unload.v`` line 361
bol_chest  ``u_spread.pair_im_q``      ``u_spread.im_prev_im_q``            -199 ps          ``bol_chest_spread.v`` line 123
bol_chest  ``u_spread.re_prev_im_q``   ``u_spread.corr_im_sum_q``           -191 ps          ``bol_chest_spread.v`` line 177
bol_chest  ``u_unload.im_s2``          ``u_unload.im_prod_s3``              -165 ps          ``bol_chest_unload.v``
bol_eq     ``u_recip_h.msb[0]``        ``zs_re_s10[0]``                     -167 ps   37     ``bol_eq.v`` line 421
bol_eq     ``recip_s10[4]``            ``xi_s11[38]``                       -163 ps   45     ``bol_eq.v`` line 453
bol_eq     ``nv_shift``                ``u_nv.nv_q``                        -151 ps          ``bol_eq_nv.v`` line 231
bol_eq     ``info_q`` (parity)         ``u_nv.rsq_s7``                      -72 ps           ``bol_eq_nv.v`` line 155
bol_ctl    ``ctl_vec[194]``            ``mul_part_q[39]``                   -99 ps    39     ``bol_ctl.v`` lines 232 to 255
bol_csr    ``paddr[5]``                ``g_ch[0].u_chan.evcnt_q[191]``      -70 ps    32     ``bol_csr_chan.v`` lines 286 to 289
=========  ==========================  ===================================  ========  =====  ====================================

4.4 Layout
----------

The units of the release build were laid out with ``make pnr-unit
UNIT=<unit>``, with the core port delays counted from a register clock pin
(section 3.2). ``bol_adc``, ``bol_cell``, ``bol_ctl``, ``bol_eq``,
``bol_gi``, ``bol_trk`` and ``bol_chest`` changed after commit ``6e24815``
and were laid out again on the commits in the table, each of which holds
the unit's RTL of this release. The shared include files changed after
``dcabd39`` by a comment and by the symbol type of the window probe, which
none of ``bol_adc``, ``bol_cell`` and ``bol_ctl`` uses. The results are
given below. Setup and hold are the worst slacks at each corner after
routing, with extracted wires, and the cell count is that of synthesis.

=========  ===========  ========  =========  ========  =========  ========  ========  =====  ==========
Unit       Commit       Cells     Setup WC   Hold WC   Setup BC   Hold BC   Unrouted  DRC    Equivalent
=========  ===========  ========  =========  ========  =========  ========  ========  =====  ==========
bol_ctl    ``dcabd39``     2,596      91 ps     33 ps     902 ps    0.6 ps  0         0      yes
bol_adc    ``dcabd39``    15,841     322 ps     22 ps   1,164 ps     20 ps  0         0      yes
bol_csr    ``6e24815``     9,789     364 ps     31 ps     875 ps      6 ps  0         0      yes
bol_rsmp   ``6e24815``    26,332     113 ps     41 ps   1,069 ps     26 ps  0         0      yes
bol_cell   ``d214688``    35,315     388 ps     33 ps     788 ps     21 ps  0         0      yes
bol_eq     ``735551a``    48,334     194 ps     28 ps     865 ps     11 ps  0         0      yes
bol_gi     ``4586a8a``   102,728      72 ps     35 ps     523 ps     15 ps  0         0      yes
bol_fft    ``6e24815``    35,056     274 ps     33 ps     850 ps     13 ps  0         0      yes
bol_p1     ``6e24815``    56,163     204 ps     46 ps     857 ps     14 ps  0         0      yes
bol_trk    ``117a3b7``   111,799     172 ps     26 ps     956 ps     13 ps  0         0      yes
bol_chest  ``4586a8a``   277,988     179 ps     18 ps     698 ps     12 ps  0         0      yes
=========  ===========  ========  =========  ========  =========  ========  ========  =====  ==========

Every unit meets setup and hold at both corners with every net routed and
no router DRC violation, and every routed netlist was proved equal to its
RTL. The check of ``bol_eq`` took 51 s of its 1,800 s budget on commit
``735551a`` (169 s on ``54ca3fe``, whose whole target took 797 s).

On commit ``6e24815`` the check of ``bol_eq`` reached the budget with 714
points undecided. On a synthesized netlist of the present RTL the points
left after 900 s were the inputs of ``u_nv.u_nf.base_q``, which the noise
factor loads with its own square. ``bol_eq`` is therefore synthesized
without the rewrites that are hardest to prove, in ``make synth-unit`` and
``make pnr-unit`` alike. The reference, the hints and the budget of the
check are those of every unit, so the claim is unchanged. The setting and
the runs behind it are given in ``tools/README.rst``. It raised the
foretold slack of the release build from 15 ps to 50 ps and lowered the
slack before repair from -211 ps to -347 ps.

``bol_chest`` had missed setup at the slow corner by 93 ps and hold at the
fast corner by 2 ps while its port delays counted from the clock port. Hold
repair then inserted 64,240 buffers behind the input ports, which a
neighbouring unit clocked from the same tree does not need. With the delays
counted from a register clock pin, its layout on the RTL before this
release's changes inserted 1,668 hold buffers and met setup by 176 ps, and
the layout in the table meets it by 168 ps. The scripts of the earlier
layouts are the flow of ``make pnr-unit`` and need no patch.

5 Not Run
=========

The steps below were not run, and their requirements are open.

- ``make pnr`` as a whole on one commit. Nine units were laid out on
  commit ``6e24815`` and two on ``54ca3fe`` (section 4.4).
- A rerun of the unit syntheses on the RTL as it stands now.
- The top-level test on the synthesized netlist, and the check that every
  control output is known after reset from unknown start values. The
  top-level testbench does not exist yet.
