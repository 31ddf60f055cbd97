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
text, the new text and the tests that must catch each one, and it was
committed before any run.

``dv/mutants/run.py`` (``make mutants``) applies each mutant to a copy of the
tree under ``build/mutants/``, never to the product, and runs the unit's tests
on the copy. A mutant is killed when a test fails on a check, an assertion or
the cycle watchdog. A copy that does not build, or a test that reaches its
wall-clock limit, is no kill. A row leaves the table only when it does not
build or its line is gone. ``dv/mutants/waivers.txt`` holds at most two waived
survivors, each with its reason.

A mutant that no test can kill because the changed value never reaches a port
is proved equal to the design by eqy instead, or by a Yosys script under
``dv/mutants/seq/`` where the proof must follow the design from reset.
``dv/mutants/equivalent.txt`` names the row, its configuration and the reason.
The runner applies the mutant to the copy as for a test and runs the proof on
the design against the copy. A script passes only when Yosys exits without
error and its last line is logged. Only a passing proof is a verdict. A proof that
fails, stays undecided or reaches its limit of one hour leaves the row
without one. Each configuration says how the two sides are read, which
blocks they share as black boxes and which signals are left unmatched.

2 Results
=========

The verdicts, from ``make mutants`` and from the runs of single rows named
after the table, are listed below.

======  ================================  ==============  ==========================================
Id      Line                              Fault           Result
======  ================================  ==============  ==========================================
M01     ``bol_rsmp_chfilt.v``             zero-to-one     survived, waived (reset value never read)
M02     ``bol_gi_metric_corr.v``          and-to-or       killed (metric read check)
M03     ``bol_trk_loop.v``                one-to-zero     killed
M04     ``bol_cell_class.v``              zero-to-one     killed
M05     ``bol_chest_ctrl.v``              ne-to-eq        killed
M06     ``bol_chest_ctrl.v``              minus-to-plus   killed
M07     ``bol_ctl.v``                     eq-to-ne        killed
M08     ``bol_trk.v``                     eq-to-ne        killed
M09     ``bol_p1_corr.v``                 eq-to-ne        killed
M10     ``bol_chest_ctrl.v``              zero-to-one     killed (``chest_restart_cpe``)
M11     ``bol_chest_col.v``               zero-to-one     killed
M12     ``bol_chest_ctrl.v``              zero-to-one     equivalent, sequential proof
M13     ``bol_fft_core.v``                zero-to-one     equivalent, proved by eqy
M14     ``bol_eq.v``                      and-to-or       killed
M15     ``bol_chest.v``                   or-to-and       killed
M16     ``bol_fft_core.v``                lt-to-le        killed
M17     ``bol_chest_ctrl.v``              eq-to-ne        killed
M18     ``bol_gi_metric_corr.v``          lt-to-le        survived, waived (write past the last index)
M19     ``bol_ctl.v``                     and-to-or       killed
M20     ``bol_chest_unload.v``            eq-to-ne        killed
M21     ``bol_p1_dec.v``                  gt-to-ge        killed (``p1_tie``)
M22     ``bol_csr.v``                     zero-to-one     killed
M23     ``bol_chest_rot.v``               drop-not        killed
M24     ``bol_fft_banks.v``               zero-to-one     killed
M25     ``bol_csr_chan.v``                eq-to-ne        killed
M26     ``bol_fft_datapath.v``            zero-to-one     killed
M27     ``bol_trk_cpe.v``                 and-to-or       killed (``trk_cp_memory_full``)
M28     ``bol_fft_core.v``                and-to-or       killed
M29     ``bol_chest_cir.v``               minus-to-plus   killed (``chest_cir_size_2k``)
======  ================================  ==============  ==========================================

M30 left the table because its line was rewritten by a later fix. M12
changes a reset value that never reaches a port, as the table below explains,
and is proved equivalent from reset.
M21 changes the winner of a tie in the P1 integer search. Its test
``p1_tie`` sets the bin limit to zero, so all 129 candidates tie, and checks
that the first one wins.

The rows M02, M10, M13, M18, M27 and M29 were run alone after their tests
or proofs were added or their lines moved, with
``python3 dv/mutants/run.py --ids`` and the row's id.
M12, whose line has moved to 245, was run alone again on the 20
``chest_*`` tests with ``python3 dv/mutants/run.py --ids M12`` and survived.
The other rows keep the
results of the last full run. M16, M26 and M28 have since moved within
``bol_fft_core.v`` and to ``bol_fft_datapath.v`` with the module split,
which changed no behaviour, and were not run again.

The tests and proofs behind the rows M10, M12, M13, M27 and M29 are listed
below.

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
        equalization, CIR, spread and unload modules and the RAM wrapper cut
        out. Their inputs become outputs that must agree and their outputs
        become inputs shared by both sides. A register that reset leaves
        undefined starts at zero on both sides. The script proves three
        things. While ``rst_n``
        is low every output agrees (SAT, one step). From the state that
        reset leaves, every output agrees in the first cycle and every
        register agrees after one clock with ``rst_n`` high (SAT, one and two
        steps). With ``rst_n`` held high the two sides agree for ever once
        every register agrees (equivalence by induction, 5,675 signals
        proved). The start state comes from a simulation that holds
        ``rst_n`` low for all its cycles, so the mutated value is in it.
        ``python3 dv/mutants/run.py --ids M12`` proved the row in 1,070 s of
        wall time (221 s of processor time on a loaded machine) and 3.2 GB.
        As a check of the setup, the same script on a copy with the reset
        value of ``recip_ready`` changed failed at the registers after one
        clock.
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
        all 1,470 partitions in 17 minutes of wall time (5 minutes of
        processor time on a loaded machine).
        As a check of the earlier setup, the same configuration on a copy
        with the reset value of ``slot_act`` changed found partitions that
        differ. That check was not run again.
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
        took about 200 s on a loaded machine, against the test's wall-clock
        limit of 600 s. Verilator runs the search at every clock edge and
        does not finish, so the row names the test of the event simulator
        alone. The mutant's jobs have 512 points and the size check fails.
======  ====================================================================

Mutants are not yet run in CI, because the unit suites behind them take about
25 minutes on eight cores.
