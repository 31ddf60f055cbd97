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

2 Results
=========

The results of the last run, by ``make mutants`` on the committed RTL, are
listed below.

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
M10     ``bol_chest_ctrl.v``              zero-to-one     survived (reset value of ``last_cpe_q``)
M11     ``bol_chest_col.v``               zero-to-one     killed
M12     ``bol_chest_ctrl.v``              zero-to-one     survived (reset value of ``dat_room``)
M13     ``bol_fft_core.v``                zero-to-one     survived (reset value of ``fin_valid``)
M14     ``bol_eq.v``                      and-to-or       killed
M15     ``bol_chest.v``                   or-to-and       killed
M16     ``bol_fft_core.v``                lt-to-le        killed
M17     ``bol_chest_ctrl.v``              eq-to-ne        killed
M18     ``bol_gi_metric_corr.v``          lt-to-le        survived, waived (write past the last index)
M19     ``bol_ctl.v``                     and-to-or       killed
M20     ``bol_chest_unload.v``            eq-to-ne        killed
M21     ``bol_p1_dec.v``                  gt-to-ge        survived (ties in the integer search)
M22     ``bol_csr.v``                     zero-to-one     killed
M23     ``bol_chest_rot.v``               drop-not        killed
M24     ``bol_fft_banks.v``               zero-to-one     killed
M25     ``bol_csr_chan.v``                eq-to-ne        killed
M26     ``bol_fft_datapath.v``            zero-to-one     killed
M27     ``bol_trk_cpe.v``                 and-to-or       survived (CP memory overflow flag)
M28     ``bol_fft_core.v``                and-to-or       killed
M29     ``bol_chest_cir.v``               minus-to-plus   no verdict: a chest test reached its time limit
======  ================================  ==============  ==========================================

M30 left the table because its line was rewritten by a later fix. M29 turns
a loop counter the wrong way, and one of the channel-estimator tests ran into
its wall-clock limit, which is no kill, so it has no verdict. Five
survivors (M10, M12, M13, M21, M27) have no new test yet and are listed in
the known issues. They are not proved equivalent. M10, M12 and M13 change a
reset value, and the tests do not observe the first cycles after a reset
closely enough to see them. M21 changes the winner of a tie in the P1 integer
search, which no test produces. M27 changes the overflow flag of the CP
memory, which no test fills.

Mutants are not yet run in CI, because the unit suites behind them take about
25 minutes on eight cores.
