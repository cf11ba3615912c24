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
KP1                146,920  44,357     573,552      37        628        -94       -176
KP4                239,555  75,349     590,400      12        598        -106      -1,595
Admission, KP1     16,080   2,897      11,176       463       825        358       0
Admission, KP4     30,696   4,722      13,253       67        519        -111      -636
=================  =======  =========  ===========  ========  =========  ========  ========

Each row was measured by its own target: ``make synth-kp1``, ``make synth-kp4``,
``make synth-admission_kp1`` and ``make synth-admission_kp4``, and
``build/synth/summary.txt`` was written from the four runs by the summary script
that ``make synth`` calls. The ``fakeram7_2048x39`` and
``fakeregfile_128x64`` macros take most of the area. Setup counts as met only
where the estimate and the fan-out figure both meet the clock. Every run meets
the estimate, and only the admission pipeline of KP1 alone also meets the
fan-out figure. The estimate keeps little margin because the tool spends spare
time on area. Paths within about 200 ps of the clock moved by up to that much
between runs on nearly the same RTL (the checksum stage of ``u_icrc``, whose RTL
did not change, was between -94 ps and 187 ps), so a figure near zero can
change sign on an unrelated edit.

Units
=====

Endpoints are grouped by the unit that holds them, so a path that starts in
another unit is listed under the unit where it ends. The figures are those of
the fan-out column above.

=============  ===============  ========  ===============  ========
Unit           KP1 failing      KP1 WNS   KP4 failing      KP4 WNS
               endpoints        (ps)      endpoints        (ps)
=============  ===============  ========  ===============  ========
u_icrc         3 of 2,734       -94       0 of 3,945       122
u_admission    0 of 6,177       178       18 of 9,899      -106
u_link         0 of 16,841      55        21 of 32,660     -28
u_sched        0 of 3,245       246       0 of 3,285       297
u_csr_pm       0 of 8,873       282       0 of 26,366      289
u_ingress      0 of 2,227       1,220     0 of 5,771       459
u_pfc          0 of 461         1,021     0 of 1,834       550
u_parser       0 of 1,261       1,297     0 of 2,026       953
u_buf          0 of 21,532      970       0 of 21,576      1,078
Output ports   0 of 935         1,630     0 of 1,289       1,436
=============  ===============  ========  ===============  ========

The failing paths of the whole builds follow. Depth counts the cells between
the launching register and the endpoint, and names are within the unit's
instance unless they start with another unit.

=============  =====  ======  =========================================  =======================================  ==========================================
Unit           Build  Slack   Start                                      End                                      Logic
                      (ps)
=============  =====  ======  =========================================  =======================================  ==========================================
u_icrc         KP1    -94     ``ic_fields_s1[30]``                       ``u_csum.ic_sum4_s2[106]``               Depth 49. The IPv4 header checksum's
                                                                                                                  first adder stage (21 full adders).
u_admission    KP4    -106    ``u_qpctx.qc_he_s1[0]``                    ``u_admit.ad_split_byp_s2[7]``           The stage-1 queue number selects the
                                                                                                                  counters for the floor split of the
                                                                                                                  charge with the release bypass.
u_link         KP4    -28     ``u_sched.u_arb.sc_last_valid_q``          ``u_queue.g_queue[27].head_q[11]``       Depth 35. The dequeue pick into a
                                                                                                                  queue's head register (fan-out 110).
=============  =====  ======  =========================================  =======================================  ==========================================

The ten worst paths of each unit, with every cell, are in
``build/synth/<run>/units/``.

Timing structure
================

The paths that missed the clock with wire loads by fan-out were taken apart in
the RTL as follows. None of these changes alters what is seen at the ports.

=====================  ==================================================================
Unit                   Structure
=====================  ==================================================================
CE rewrite             The ECN byte and the IPv4 checksum are selected at the L3 offset
(``kp_sched_fmt``)     and updated on the way into the held beat, and put back into the
                       cell on its way out to the output buffer. The checksum update is
                       a subtract of the ECN step (one or two) with an end-around
                       borrow, which gives the same word as the incremental equation.
Dequeue pick           The strict, round-robin and port picks are formed side by side
(``kp_sched_arb``)     from one-hot vectors, for the running round and for a new round,
                       and the replenish decision only chooses between them. The class
                       and port are taken from a one-hot class.
Descriptor banks       The read enable of each bank is formed from terms that each queue
(``kp_link_queue``,    keeps ahead of the pick, so the dequeue index selects only the
``kp_link_dram``)      result. The write buffer's next count is formed for a cycle with
                       a read and for one without.
ECN judgement          The queue's minimum, maximum and slope are selected in stage 1 by
(``kp_ecn``)           the stage-1 queue number, and the QP thresholds are taken in the
                       same stage. The product (d - min) * slope is formed as d * slope
                       less min * slope, which stage 3 takes off, so the late depth goes
                       straight into the multipliers. The QP product is split by slope
                       quarters because the QP occupancy arrives late from the QP
                       pipeline's forwarding.
=====================  ==================================================================

The scheduler's pick, the descriptor banks' read enables and the write
buffer's count were shown equal to the previous RTL with Yosys's equivalence
passes (``equiv_make`` and ``equiv_simple``, and ``equiv_induct`` for the pick),
for one and four ports. The checksum step was compared with the incremental
equation for every checksum value and both ECT codepoints. These checks were
run once and are not part of the repository. The ECN products are covered by
the unit and top-level tests only.

Admission pipeline
==================

Alone, the admission pipeline meets the clock by the estimate (463 ps in KP1
and 67 ps in KP4). By the fan-out figure KP1 meets it (358 ps) and KP4 misses
it by 111 ps, on the path from the stage-1 queue number into the floor split of
the charge, ``u_admit.ad_split_byp_s2``, which forms the split for both bypass
sources of the counters selected a cycle early. The counted release, which
reaches the same split, made this path longer, and one round of fixes took it
from -171 ps to a pass on its own branch before the merge with the ECN and
clock-gating changes.

Clock gating
============

Each register group is clocked through ``kp_clock_gate``, which synthesis maps
to one ``ICGx1_ASAP7_75t_R`` cell. The register bits behind each gate are
counted in the netlist of each build by ``dv/checkers/cg_table.py``, which
follows every register clock pin back through buffers to a gate or to
``clk``. A gate that takes its clock from another gate is recorded with that
parent, and the RAM macros are not counted. The script writes the table that
the clock-enable monitor of the testbench reads, one file a build
(``dv/checkers/kp_cg_table_kp1.svh`` and ``dv/checkers/kp_cg_table_kp4.svh``).
The tables must be written again after every change of the RTL, from the
netlists of ``make synth-kp1`` and ``make synth-kp4``.

=====  =====  ===========  ===================  ==========
Build  Gates  Gated bits   Free-running bits    Free share
=====  =====  ===========  ===================  ==========
KP1    360    40,125       4,232                9.5%
KP4    924    69,806       5,543                7.4%
=====  =====  ===========  ===================  ==========

The figures were read from the netlists of ``make synth-kp1`` and ``make
synth-kp4``. The holding registers of the RAM wrappers are clocked only in the
cycle after a read, and every entry of ``kp_fifo`` only in the cycle it is
written. Most of the remaining free-running bits are pointers, counters and
valid flags.

The monitor, ``u_cg_monitor`` in ``kp_top``, adds the total register bits and
the bits whose gate is off in every cycle, so a test takes the gated share of
register-bit cycles over its window from two readings. A gate is counted as
off when its own enable or the enable of any gate above it is low. The monitor
selects the table of its build by ``NUM_PORTS``. A table entry with no gate in
the design stops the build of the simulation, and a gate with no table entry
stops the simulation at time zero.

====================  ==========  ==========================================
Signal                Width       Meaning
====================  ==========  ==========================================
``cg_total_q``        64          register-bit cycles since reset
``cg_off_q``          64          register-bit cycles with the gate off,
                                  since reset
``cg_banks_asleep``   8           data banks asleep in this cycle
``cg_wfifo_count``    8           entries in the elastic write FIFO in
                                  front of the bank writes
``cg_port_rx_on``     NUM_PORTS   the clock of the port's ingress, parser
                                  and ICRC state is enabled
``cg_port_pfc_on``    NUM_PORTS   the clock of the port's PFC state is
                                  enabled
====================  ==========  ==========================================

Sign-off
========

The sign-off checks take the synthesized netlist of each build, which ``make
eqcheck-<build>`` writes again into ``build/eqcheck/<build>/in/`` with the
script and options of ``make synth`` and with the inner stages that guide the
equivalence checker. The stages do not change the netlist, and the cell counts
equal those of the Results table. The commands are in ``tools/``.

Equivalence
-----------

The checker proves the whole flat netlist of a build equal to the RTL as
synthesis reads it, with the ``SYNTHESIS`` branch of the RAM and clock-gate
wrappers. The RAM macros and the ``ICGx1_ASAP7_75t_R`` cells are library cells
on both sides. The macros are compared at their pins, so their contents are
not part of the proof, and the clock gates are compared as cells, so each
gated clock of the netlist must be the gated clock of the RTL. The job names
``clk`` as the only clock and requires plain controls, so every clock passes
only buffers and clock gates and every clear comes from the reset
synchronizer. Registers are matched through the stages rather than one to
one, because synthesis removes constant and merged register bits, and the
netlist must act from every power-up state as the RTL does from some state.
The checker's rule against glitches on clocks and clears is off, because with
it on the last stage of the reset synchronizer has no partner of its own and
the KP1 runs ended with no answer (``tools/README.rst``). Only a pass counts.
A run that ends with no answer or outlasts its budget of 3,600 s fails. Each
build is taken whole in one run.

=====  ====================  ===============  =========  ======================
Build  Result                Compare points   Wall time  Target
=====  ====================  ===============  =========  ======================
KP1    equivalent            17,317           604 s      ``make eqcheck-kp1``
KP4    equivalent            19,021           3,280 s    ``make eqcheck-kp4``
=====  ====================  ===============  =========  ======================

Both ended with exit 0. The compare points are the output bits (1,333 in KP1
and 1,345 in KP4), the register inputs that the checker compares directly
(1,080 and 2,772) and the 14,904 pins of the 204 macros of each build (160
``fakeram7_2048x39`` and 44 ``fakeregfile_128x64``). The references hold
45,166 and 76,820 register bits and the netlists 44,717 and 76,273. The wall
times were measured with the other jobs of an 8-core machine running (load
average 22 to 37), where KP4 got about half a core a thread, so KP4 came
within 320 s of its budget. With the control rule on, three KP1 runs had
ended with no answer after 17 to 31 minutes.

Gate-level simulation
---------------------

The netlist runs in the sign-off simulator with the ASAP7 RVT cell models,
without timing (specify blocks off, no SDF), and with models of the two macros
under ``dv/gls``. The macro models start with unknown contents, and their
outputs go unknown after a write or an unknown enable, because the wrappers
read them only in the cycle after a read. The test, ``mixed_traffic`` in
``dv/gls/test_gls_traffic.py``, runs unchanged on both builds. It uses the
environment and Python model of the top-level tests, and every packet, counter,
CNP request and QP entry is checked against that model as in those tests.

Each port receives RoCEv2 frames over IPv4 and IPv6 and non-IP frames from 60
to 2,500 bytes, one RoCEv2 frame with a bad ICRC, four ECT frames on priority
0, whose queue marks from 0 to 8 cells at the steepest slope, and four
700-byte frames on the lossless priority 1 (XOFF at 20 cells, XON at 5,
headroom 200 cells). The host is held behind a strict-priority 9,000-byte
frame while they arrive, so the queues fill. The test then requires XOFF and one ECN mark or more in the model
on every port, the ICRC drop, and a PFC XOFF frame followed at last by an XON
frame on every port, after which the host drains every queue.

=====  ==========================================  ==========  ==================
Build  Result                                      Wall time   Target
=====  ==========================================  ==========  ==================
KP1    passed: 15 packets as the model, the ICRC   947 s       ``make gls-kp1``
       drop, 4 marks and 1 CNP request, one XOFF
       and one XON frame, 6,900 cycles
KP4    failed: ``cnp_tvalid`` is X at 13,868 ns    1,583 s     ``make gls-kp4``
       (about 4,620 cycles after reset), during
       the register set-up, so the testbench
       stops on it before any frame is sent
=====  ==========================================  ==========  ==================

The wall times are those of an 8-core machine that other jobs kept loaded
(load average 25 to 37), so the netlists ran at about 9 cycles a second (KP1)
and 3 (KP4). The same KP4 test passed on the RTL from a random two-state start
in the sign-off simulator, with 57 packets as the model and an XOFF and an XON
frame on each port, and failed on the RTL from X, where 30 packets were never
delivered. These two RTL runs were made by hand with the options of
``make xstart-rtl-kp4`` and the test filter of ``make gls-kp4``, and have no
target of their own. The KP4 failure therefore comes from state that the RTL
leaves unknown after reset, not from synthesis, and is a known issue.

Start from X
------------

``x_start_idle`` in the same file starts the netlist with every register and
macro word unknown and no initial values, holds reset for 8 cycles, waits for
the QP memory clear and then idles for 4,000 cycles. From the first falling
clock edge after ``rst_n`` rises it reads every output below once a cycle and
fails on any bit that is X or Z. The same test runs on the RTL, with the
bound checkers, from a random two-state start of ``kp_top``.

====================  =============================================
Output                Kind
====================  =============================================
``mac_rx_tready``     ready, one bit a port
``pfc_req``           PFC request, one bit a port
``pfc_tvalid``        valid, one bit a port
``pfc_tlast``         last, one bit a port
``host_tvalid``       valid
``host_tlast``        last
``cr_tready``         ready
``cnp_tvalid``        CNP request valid
``s_axil_awready``    AXI4-Lite handshake
``s_axil_wready``     AXI4-Lite handshake
``s_axil_bvalid``     AXI4-Lite handshake
``s_axil_arready``    AXI4-Lite handshake
``s_axil_rvalid``     AXI4-Lite handshake
``qacceptn``          Q-Channel acknowledge
``qdeny``             Q-Channel acknowledge
``qactive``           Q-Channel active
``irq``               interrupt
====================  =============================================

Each run samples the 17 outputs in 8,102 cycles after reset.

=====================  ==========================================  ===========================
Run                    Result                                      Target
=====================  ==========================================  ===========================
KP1 netlist from X     failed: ``host_tlast`` is X in every cycle  ``make xstart-netlist-kp1``
                       after reset, the other outputs are known
KP4 netlist from X     failed: ``host_tlast`` is X in every cycle  ``make xstart-netlist-kp4``
                       after reset, and ``qactive`` from 4,099
                       cycles after reset on
KP1 RTL, random        passed                                      ``make xstart-rtl-kp1``
two-state start
KP4 RTL, random        passed                                      ``make xstart-rtl-kp4``
two-state start
=====================  ==========================================  ===========================

``host_tlast`` is driven by the host output register, which has no reset and
is loaded only with a beat, so it stays unknown until the first packet leaves.
The RTL from X (by hand, without the two-state option) shows the same outputs
unknown from the same cycles on both builds, so neither is an artefact of
synthesis. A two-state start cannot show an X or a Z, so the RTL runs show
only that the control outputs settle and the bound checkers hold from a random
start.

Checks
======

Synthesis refuses a combinational loop, and all four runs completed. The only
latch cells in the netlists are the ``ICGx1_ASAP7_75t_R`` cells of
``kp_clock_gate`` (360 in KP1 and 924 in KP4, from ``make synth-kp1`` and
``make synth-kp4``), and ``make synth`` fails on any other.

Not run
=======

No layout was made, so no figure above is a post-layout slack, and no routed
netlist was checked for equivalence or simulated. Hold, the fast corner and
power were not run. The netlists of the admission pipeline built alone were
not checked.
