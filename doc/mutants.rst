==============================
Bolero-DEMOD Mutants
==============================

1 Method
========

The mutants are deliberate test bugs. ``dv/mutants/draw.py`` drew 30 RTL lines
once with ``shuf`` from a fixed random source, 15 from control logic and 15
from the datapath, across the units, and gave each line the first fault of a
fixed operator list that applies to it (``==`` and ``!=`` swapped, ``&&`` and
``||`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``+`` and ``-`` swapped,
``1'b1`` and ``1'b0`` swapped, a ``!`` dropped). Bit ranges and replication
counts are never mutated. The table ``dv/mutants/mutants.csv`` holds the old
text, the new text and the test that must catch each one, and every row was
committed before any run of it. A later draw (``draw.py --add``) only appends
rows. It takes them from the class that is short of its half, among the lines
not yet in the table, with the seed raised by the id of the first new row.

``dv/mutants/run.py`` (``make mutants``) applies each mutant to a copy of the
tree under ``build/mutants/``, never to the product, lints the copy with the
mutated unit as the top, and runs the row's test on the copy. A mutant is
killed when the test fails and its log shows a failed check, an assertion or
the cycle watchdog. A copy that does not build, a test that reaches its
wall-clock limit and a test that stops for any other reason (a crash of its
script, for example) are no kill. A row leaves the table only when it does not
build or its line is gone, and a row whose line has moved follows it.
``dv/mutants/waivers.txt`` holds at most two waived survivors, each with its
reason.

A mutant that no test can kill because the changed value never reaches a port
is proved equal to the design by eqy instead, or by a Yosys script under
``dv/mutants/seq/`` where the proof must follow the design from reset.
``dv/mutants/equivalent.txt`` names the row, its configuration and the reason.
The runner applies the mutant to the copy as for a test and runs the proof on
the design against the copy. A script passes only when Yosys exits without
error and its last line is logged. Only a passing proof is a verdict. A proof
that fails, stays undecided or reaches its limit of one hour leaves the row
without one. Each configuration says how the two sides are read, which
blocks they share as black boxes and which signals are left unmatched.

2 Results
=========

Every row was run alone with ``python3 dv/mutants/run.py --ids`` and the
row's id, against the test named in the table, except the waived row M01.
The verdicts below come from those runs, made on earlier commits of this
release line. The line numbers are those of the current RTL, and the table
file follows every moved line. M02, M03 and M08 were run again on commit
be04f16 after their lines moved and were killed. After the epoch state of
the channel estimator, the CPE step of a symbol without products and the
sampling pull-in moved their lines, M03, M05, M06, M10, M14, M15, M17 and
M29 were run again with ``python3 dv/mutants/run.py --ids`` and were killed,
and the sequential proof of M12 was run again and closed. After the window
probe moved their lines, M03, M05, M06, M08, M10, M15, M17, M20, M27 and
M29 were run again in the same way and were killed (M27's text lost two
aligning spaces). M05 now acts on
the line that releases and closes the waiting slots at a new epoch. The
proof of M18 was run
again on that commit and reached its limit of one hour on the loaded
machine, so M18 has no verdict on this RTL, and the proof listed for it is
that of an earlier commit. The twelve rows of the CI suite run in every CI
run against the current RTL. The other rows were not run on this release's
last RTL changes (the ring rotation, the image measurement, the guard
decision on the P2 guard, the causal DVB-T frame start and the refined
carrier word).

===  ============================  =============  ==============================  ============================
Id   Line                          Fault          Test or proof                   Result
===  ============================  =============  ==============================  ============================
M01  ``bol_rsmp_chfilt.v:146``     zero-to-one    none                            survived, waived
M02  ``bol_gi_metric_corr.v:125``  and-to-or      ``gi_metric_dvbt_awgn``         killed (assertion)
M03  ``bol_trk_loop.v:817``        one-to-zero    ``trk_loop``                    killed (assertion)
M04  ``bol_cell_class.v:202``      zero-to-one    ``cell_t2``                     killed (assertion)
M05  ``bol_chest_ctrl.v:402``      ne-to-eq       ``chest_restart``               killed (check)
M06  ``bol_chest_ctrl.v:467``      minus-to-plus  ``chest_restart``               killed (assertion)
M07  ``bol_ctl.v:464``             eq-to-ne       ``ctl_sequence``                killed (assertion)
M08  ``bol_trk.v:238``             eq-to-ne       ``trk_est_1k``                  killed (check)
M09  ``bol_p1_corr.v:504``         eq-to-ne       ``p1_tie``                      killed (check)
M10  ``bol_chest_ctrl.v:315``      zero-to-one    ``chest_restart_cpe``           killed (check)
M11  ``bol_chest_col.v:105``       zero-to-one    ``chest_pattern_dx6_dy2_nofc``  killed (watchdog)
M12  ``bol_chest_ctrl.v:332``      zero-to-one    ``seq/M12.ys``                  equivalent, sequential proof
M13  ``bol_fft_core.v:389``        zero-to-one    ``eqy/M13.eqy``                 equivalent, proved by eqy
M14  ``bol_eq.v:104``              and-to-or      ``eq_cells_64qam_1k``           killed (watchdog)
M15  ``bol_chest.v:532``           or-to-and      ``chest_pattern_dx6_dy2_nofc``  killed (check)
M16  ``bol_fft_core.v:95``         lt-to-le       ``fft_sqnr_1k_verilator``       killed (check)
M17  ``bol_chest_ctrl.v:157``      eq-to-ne       ``chest_pattern_dx6_dy2_nofc``  killed (watchdog)
M18  ``bol_gi_metric_corr.v:548``  lt-to-le       ``eqy/M18.eqy``                 no verdict (proof time-out)
M19  ``bol_ctl.v:179``             and-to-or      ``ctl_sequence``                killed (check)
M20  ``bol_chest_unload.v:67``     eq-to-ne       ``chest_pattern_dx6_dy2_nofc``  killed (watchdog)
M21  ``bol_p1_dec.v:489``          gt-to-ge       ``p1_tie``                      killed (check)
M22  ``bol_csr.v:432``             zero-to-one    ``csr_regs``                    killed (check)
M23  ``bol_chest_rot.v:158``       drop-not       ``chest_pattern_dx6_dy2_nofc``  killed (assertion)
M24  ``bol_fft_banks.v:68``        zero-to-one    ``fft_sqnr_1k``                 killed (check)
M25  ``bol_csr_chan.v:462``        eq-to-ne       ``csr_regs``                    killed (check)
M26  ``bol_fft_datapath.v:412``    zero-to-one    ``fft_sqnr_1k``                 killed (check)
M27  ``bol_trk_cpe.v:100``         and-to-or      ``trk_cp_memory_full``          killed (check)
M28  ``bol_fft_core.v:437``        and-to-or      ``fft_sqnr_1k``                 killed (check)
M29  ``bol_chest_cir.v:140``       minus-to-plus  ``chest_cir_size_2k``           killed (check)
M30  ``bol_p1_pass.v:273``         lt-to-le       ``eqy/M30.eqy``                 equivalent, proved by eqy
===  ============================  =============  ==============================  ============================

The first M30 left the table because its line in the tracking loop was
rewritten by a later fix. The present M30 was drawn with ``draw.py --add``
from the datapath lines, which were one short of their half. M03's text
occurs nine times in ``bol_trk_loop.v``, and the row follows the one in the
``S_MUL_F`` state, which its earlier line numbers point to. M06, which acts
only on a restart during an unload, survived ``chest_pattern_dx6_dy2_nofc``
and is killed by ``chest_restart``. M26 and M28 first stopped the transform test's
script with a Python exception (an output word of X, and jobs that had no
SQNR because their framing failed), which is no kill. The script now reports
both as failures, and the two rows are killed by its checks.

M01 stays waived, with the reason given in ``dv/mutants/waivers.txt``. A
k-induction of ``bol_rsmp_chfilt`` against the mutant, with the mutated flag
and its copy compared only while their valid flags are set, was tried and did
not close up to length 4, so it was not kept.

3 Tests and Proofs
==================

The tests and proofs behind the rows M10, M12, M13, M16, M18, M27, M29 and
M30 are described below.

======  ====================================================================
Id      Test or proof
======  ====================================================================
M10     ``chest_restart_cpe`` unloads a P2 right after reset and holds its
        CPE pulse back (``dv/unit/chest/tb_chest_cpe.sv``), so the restart
        that follows must hand the symbol the last CPE received, which is
        zero. The bound checker ``chest_cpe_chk`` compares the CPE of every
        equalization pass with the CPE the symbol received or, after a
        restart, with the last one received before it. The mutant starts
        the pass with ``0xFFFF``.
M12     No test. The controller's room flag reaches the port only as
        ``dat_room = room and recip_ready``. ``recip_ready`` is low in reset
        and for 240 cycles after it, and the flag is rewritten in the first
        cycle after reset, so the mutant changes no port. A partitioned eqy
        run of ``bol_chest`` did not finish within its hour (5,011 of 5,816
        partitions, about 50 s each for the metadata ring), so the row is
        proved by ``dv/mutants/seq/M12.ys`` instead. It reads ``bol_chest``
        at ``MAX_FFT_LOG2 = 13`` on both sides, with the column,
        equalization, CIR, spread, unload and centre-carrier modules and the
        RAM wrapper cut out. Their inputs become outputs that must agree and
        their outputs become inputs shared by both sides. A register that
        reset leaves undefined starts at zero on both sides. The script
        proves three things. While ``rst_n`` is low every output agrees
        (SAT, one step). From the state that reset leaves, every output
        agrees in the first cycle and every register agrees after one clock
        with ``rst_n`` high (SAT, one and two steps). With ``rst_n`` held
        high the two sides agree for ever once every register agrees
        (equivalence by induction, 5,632 signals proved). The start state
        comes from a simulation that holds ``rst_n`` low for all its cycles,
        so the mutated value is in it. On this release the script first
        stopped with an error at the centre-carrier correction, added to
        ``bol_chest`` since the proof was written, because its memory has no
        SAT model. That module is now cut out with the others, and ``python3
        dv/mutants/run.py --ids M12`` proved the row in 573 s of wall time
        (307 s of processor time on a loaded machine) and 3.2 GB. As a check
        of the setup, the same script on the mutant copy with the reset
        value of ``recip_ready`` also changed failed at the ports while
        ``rst_n`` is low.
M13     ``fin_valid`` is read only by the scheduler, which takes it only for
        a slot it marked busy, and no slot is busy in reset or in the first
        cycle after it. ``dv/mutants/eqy/M13.eqy`` proves ``bol_fft``
        unchanged at ``NCH = 2`` and ``MAX_FFT_LOG2 = 13``. Both sides start
        from the state that reset leaves, the bank pipeline is a shared
        black box, ``fin_valid`` and the scheduler's busy flags are left
        unmatched, and the scheduler's outputs, which show the busy flags,
        form one partition. The start state comes from a simulation that holds
        ``rst_n`` low for all its cycles. An earlier setup released reset in
        the last simulated cycle, which rewrote ``fin_valid`` before the
        proof began, so the mutated value was not in the start state. With
        the corrected setup ``python3 dv/mutants/run.py --ids M13`` proved
        all 1,470 partitions on this release in 15 minutes of wall time
        (266 s of processor time by eqy's count, on a loaded machine).
        As a check of the earlier setup, the same configuration on a copy
        with the reset value of ``slot_act`` changed found partitions that
        differ. That check was not run again.
M16     ``bit_len`` takes a word of ``DW - 1`` bits, and the mutant's loop
        reads one bit past that range. The event simulator returns X for
        the bit and its ``if`` takes the else branch, so the mutant passes
        ``fft_sqnr_1k``. It also passes ``fft_sqnr_1k_random_init``, which
        runs the event simulator in two states. The Verilator build of the
        same test, ``fft_sqnr_1k_verilator``, fails all seven SQNR checks on
        the mutant. The kill therefore rests on how a simulator resolves a
        read past the range, which synthesis may also resolve either way.
        The other transform tests were not run on this row.
M18     The reset loop of the metric accumulators runs to ``hi <= NHYP``
        and writes index ``NHYP``, past the end of the arrays, which
        changes no register. ``dv/mutants/eqy/M18.eqy`` compares
        ``bol_gi_metric_corr``, which has no submodule, port by port and
        register by register, with the asynchronous reset modelled by
        async2sync. ``python3 dv/mutants/run.py --ids M18`` proved all
        4,552 partitions in 549 s of wall time (173 s of processor time by
        eqy's count). The row was waived before this proof.
M27     ``trk_cp_memory_full`` loads a CP table of exactly 1,024 carriers at
        8K, as many as the CP memory holds at ``MAX_FFT_LOG2 = 15``. The
        memory is full without overflow, so every symbol must give its
        estimate. The mutant flags an overflow and the CPE steps miss the
        model by 1.29 rad.
M29     ``chest_cir_size_2k`` runs a 2K frame with Dx 3, whose 569 columns
        need a 1,024-point impulse response, the first size above the
        512-point minimum that every 1K test uses. The mutant turns the size
        search into a loop of 2^31 passes. The event simulator runs it only
        when the configuration changes, and the mutant's run of the test
        took 252 s on a loaded machine, against the test's wall-clock
        limit of 600 s. Verilator runs the search at every clock edge and
        does not finish, so the row names the test of the event simulator
        alone. The mutant's jobs have 512 points and the size check fails.
M30     The clear loop of the second class accumulators runs to
        ``cls_n <= CLS2_N`` and writes index ``CLS2_N``, past the end of the
        arrays. ``dv/mutants/eqy/M30.eqy`` compares ``bol_p1_pass``, which
        has no submodule, in the same way as M18.
        ``python3 dv/mutants/run.py --ids M30`` proved it in 216 s of wall
        time (114 s of processor time by eqy's count). The row was not run
        against the P1 tests. As a check of the setup, the same
        configuration on a copy whose loop stops one index early, which
        leaves the last accumulator uncleared, could not prove the
        accumulator partitions and failed.
======  ====================================================================

4 Mutants in CI
===============

The rows of the units whose own tests all pass run in the CI suite from
``dv/mutants/tests.txt``, which ``dv/run_tests.py`` reads with the other test
lists. A unit's tests count as passing when none of them is listed as a known
issue. These units are adc, cell, csr, ctl, fft, rsmp and trk, and adc has no
row. Each entry runs ``python3 dv/mutants/run.py --ci --ids`` with the
row's id, on a copy, against the one test that the table names. The entry
passes when the mutant is killed. It fails when the mutant survives, does not
build, stops without a failed check or reaches its limit.

M01 of rsmp is waived and does not run. M13 of fft is proved equivalent, but
its proof takes 15 minutes of wall time and 4.4 processor-minutes, so it does
not run in CI. The rows of chest, eq, gi and p1 are not in CI, because each
of these units has tests listed as known issues (``chest_miso_dx6_dy2_nofc``,
``eq_csi_wiener_b3_rand``, ``gi_metric_t2_echo_248_2k_seed6`` and
``p1_sfn_1024``). Their rows join CI
when those tests pass.

The entries were run one after another under ``/usr/bin/time`` while the
machine carried other work (load average 30 to 45 on eight cores), so their
wall times are long against their processor times. The times are listed
below.

==============  =========================  ========  =============
Entry           Test                       Wall (s)  Processor (s)
==============  =========================  ========  =============
``mutant_M03``  ``trk_loop``                     30            4.5
``mutant_M04``  ``cell_t2``                      16            3.1
``mutant_M07``  ``ctl_sequence``                 11            2.0
``mutant_M08``  ``trk_est_1k``                   23            4.3
``mutant_M16``  ``fft_sqnr_1k_verilator``       113           47.7
``mutant_M19``  ``ctl_sequence``                 16            2.1
``mutant_M22``  ``csr_regs``                     26            4.0
``mutant_M24``  ``fft_sqnr_1k``                  31            4.6
``mutant_M25``  ``csr_regs``                     25            4.3
``mutant_M26``  ``fft_sqnr_1k``                  26            4.8
``mutant_M27``  ``trk_cp_memory_full``           27            4.8
``mutant_M28``  ``fft_sqnr_1k``                  40           10.6
==============  =========================  ========  =============

The twelve entries take 97 processor-seconds in all, against the budget of
about 10 processor-minutes, and 385 s of wall time one after another. M16
takes half of it, because its test builds the transform unit in Verilator.
A later run of the twelve through ``python3 dv/run_tests.py --jobs 2 --test
'mutant_*'``, on a less loaded machine, passed all of them in 94 s of wall
time and 95 processor-seconds.
Each killing test was also run on the design itself with
``python3 dv/run_tests.py --test`` and passed.
