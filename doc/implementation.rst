==============
Implementation
==============

Both builds are synthesized whole and flat at 333 MHz against the ASAP7 RVT
standard cells of the slow corner (SS) and the ``fakeram7_2048x39`` and
``fakeregfile_128x64`` macros, which the RAM wrappers place for arrays over
4,096 bits. The cells that the platform bars are barred here too, but for
``ICG*``, because the clock-gate wrapper instantiates ``ICGx1_ASAP7_75t_R``. A
run of KP4 takes under three minutes, so no build is split into units. The
admission pipeline (``kp_admission``) is also synthesized alone for each port
count, because the design review asked for a timing run of its multiply stage
(Design review, case 2).

``make synth`` runs all four and writes the netlists and reports to
``build/synth/``, one folder a run, with ``build/synth/summary.txt`` on top.
``make synth-kp1``, ``make synth-kp4``, ``make synth-admission_kp1`` and
``make synth-admission_kp4`` run one each. The commands and the tool versions
are in ``tools/``.

Constraints
===========

``syn/kp_top.sdc`` holds the constraints of the top, in picoseconds.

=====================  ==================  ====================================
Constraint             Value               Reason
=====================  ==================  ====================================
Clock ``clk``          3,000 ps            333 MHz
Input delay            max 600, min 50     Every port is synchronous to
                                           ``clk``. The neighbours are taken to
                                           use a fifth of the cycle. The
                                           minimum is a clock-to-output at the
                                           fast corner.
Output delay           max 600, min 50     As for inputs
``rst_n``              false path          At the top it only clears the reset
                                           synchronizer. A unit built alone
                                           times it as an input, since it then
                                           stands for the synchronized reset.
Maximum transition     320 ps              The library limit, stated on the
                                           design so that synthesis buffers
                                           wide nets itself
=====================  ==================  ====================================

Only setup is timed in synthesis. The minimum delays are there for layout.

Results
=======

Three setup figures are given for each run, all at the slow corner and none of
them from a layout. The layout estimate is the synthesis tool's own estimate
after placement, clock tree and port buffers, and it is what the tool builds
to. The static timing of the netlist as written takes the clock as ideal, and
is given once with the pin loads alone and once with wire loads by fan-out
before any repair. The first static figure leaves out the recovery checks of
the asynchronous resets, whose tree is built in layout.

=================  =======  =========  ===========  ========  =========  ========  ========
Run                Cells    Registers  Area (um2)   Estimate  Pin loads  Fan-out   Fan-out
                                                    (ps)      (ps)       WNS (ps)  TNS (ps)
=================  =======  =========  ===========  ========  =========  ========  ========
KP1                151,384  42,494     572,868      8         422        -324      -13,537
KP4                272,300  73,110     591,898      94        385        -276      -1,813
Admission, KP1     9,478    1,627      10,192       17        154        -271      -18,069
Admission, KP4     19,918   3,188      11,728       30        220        -229      -97,123
=================  =======  =========  ===========  ========  =========  ========  ========

Every row was measured by ``make synth``, and each run has a target of its
own: ``synth-kp1``, ``synth-kp4``, ``synth-admission_kp1`` and
``synth-admission_kp4``. The 160 ``fakeram7_2048x39`` and 43
``fakeregfile_128x64`` macros take 96% of the area of KP1. Setup counts as met
only where the estimate and the fan-out figure both meet the clock, so the
target reports it as not met for every run. The estimate keeps little margin
because the tool spends spare time on area. The fan-out figure shows the paths
that are deep enough to fail once wires are added, unless layout repairs them.

Units
=====

Endpoints are grouped by the unit that holds them, so a path that starts in
another unit is listed under the unit where it ends. The figures are those of
the fan-out column above.

=============  ===============  ========  ===============  ========
Unit           KP1 failing      KP1 WNS   KP4 failing      KP4 WNS
               endpoints        (ps)      endpoints        (ps)
=============  ===============  ========  ===============  ========
u_csr_pm       17 of 8,461      -324      4 of 25,944      -51
u_link         252 of 16,338    -172      9 of 32,058      -52
u_admission    6 of 4,801       -133      14 of 7,947      -276
u_sched        0 of 3,209       213       0 of 3,249       150
u_icrc         0 of 2,731       251       0 of 3,942       67
u_ingress      0 of 2,223       1,436     0 of 5,734       449
u_pfc          0 of 461         1,120     0 of 1,834       701
u_parser       0 of 1,259       1,197     0 of 2,024       1,055
u_buf          0 of 21,524      1,360     0 of 21,568      1,364
Output ports   0 of 935         1,377     0 of 1,289       1,475
=============  ===============  ========  ===============  ========

The worst path of each unit with negative slack follows. Depth counts the
cells between the launching register and the endpoint, and names are within
the unit's instance.

=============  =====  ======  =================================  ===================================  ==========================================
Unit           Build  Slack   Start                              End                                  Logic
                      (ps)
=============  =====  ======  =================================  ===================================  ==========================================
u_csr_pm       KP1    -324    ``u_drop.op_addr_s1[2]``           ``u_drop.last_wr_data_q[63]``        Depth 59. The read-modify-write of the
                                                                                                      drop counters in ``kp_csr_drop``: the
                                                                                                      address compare of the write forward, the
                                                                                                      64-bit select between the forwarded and
                                                                                                      the read count (65 loads) and the 64-bit
                                                                                                      increment.
u_csr_pm       KP4    -51     ``u_drop.u_ram.g_macro.read_q``    ``u_drop.last_wr_data_q[63]``        Depth 54. The same increment, from the
                                                                                                      hold select of the RAM wrapper's read
                                                                                                      data (64 loads).
u_link         KP1    -172    ``g_port[0].u_port.u_pend``        ``u_rel.owed_q[6][14]``              Depth 44. From the pending FIFO read
                              ``.rd_ptr_q[2]``                                                        pointer through a net of 159 loads and
                                                                                                      two carry chains (21 full adders) into
                                                                                                      the add and subtract of ``owed_q`` in
                                                                                                      ``kp_link_rel``.
u_link         KP4    -52     ``u_queue.valid_q[31]``            ``u_queue.g_bank[0].u_dram``         Depth 50. Queue state to the descriptor
                                                                 ``.buf_data_q[3][62]``               write of a bank, through the slot of the
                                                                                                      write buffer of ``kp_link_dram`` and a
                                                                                                      select of 122 loads.
u_admission    KP1    -133    ``u_qpctx.qc_he_s2[4]``            ``u_admit.ad_shared_total[13]``      Depth 49. The header's queue selects that
                                                                                                      queue's counters (120 loads), then the
                                                                                                      floor sum, the compare with the free pool
                                                                                                      and its threshold, the admit decision and
                                                                                                      the choice between ``ad_st_chg`` and
                                                                                                      ``ad_st_rel`` (22 full adders).
u_admission    KP4    -276    ``u_qpctx.qc_he_s2[2]``            ``u_admit.ad_shared_total[14]``      Depth 49. As in KP1, with 32 queues
                                                                                                      behind the select (126 loads).
=============  =====  ======  =================================  ===================================  ==========================================

The ten worst paths of each unit, with every cell, are in
``build/synth/<run>/units/``.

Admission pipeline
==================

Alone, the admission pipeline meets the clock by the estimate (17 ps in KP1
and 30 ps in KP4) and misses it by the fan-out figure (-271 ps and -229 ps).
Those worst paths start at the ``cs_shared_pool`` port, whose 600 ps budget
stands in for the register that drives it at the top, and end at
``u_admit.ad_shared_total``. The worst path between registers is -46 ps in
KP1, from ``u_qpctx.qc_he_s2`` to ``u_admit.g_queue[0].fu[14]``, and every such
path meets the clock in KP4.

The multiply stage of ``kp_ecn`` meets the clock in every run. Its worst path
from the differences runs from ``ec_q_diff_s3`` through the products ``ec_q_prod_s3`` and
``ec_qp_prod_s3``, their compare with the draw, the mark and the CNP request,
into the CNP FIFO, which is pushed in the same stage. Its slack is 58 ps alone
in KP1 (depth 53, to ``u_cnp_fifo.wr_ptr_q[1]``), 203 ps alone in KP4, 131 ps
in the whole KP1 and 441 ps in the whole KP4.

Checks
======

Synthesis refuses a combinational loop, and all four runs completed. The only
latch cells in the netlists are the ``ICGx1_ASAP7_75t_R`` cells of
``kp_clock_gate`` (148 in KP1, 289 in KP4), and ``make synth`` fails on any
other.

Not run
=======

No layout was made, so no figure above is a post-layout slack. Hold, the fast
corner, power and an equivalence check of the netlists against the RTL were
not run.
