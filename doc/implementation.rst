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
KP1                155,298  43,289     573,486      1         477        -195      -32,198
KP4                267,570  74,328     591,768      10        564        -139      -1,007
Admission, KP1     10,237   1,872      10,318       29        384        -147      -412
Admission, KP4     20,145   3,434      11,778       17        527        -24       -24
=================  =======  =========  ===========  ========  =========  ========  ========

Every row was measured by ``make synth``, and each run has a target of its
own: ``synth-kp1``, ``synth-kp4``, ``synth-admission_kp1`` and
``synth-admission_kp4``. The ``fakeram7_2048x39`` and ``fakeregfile_128x64``
macros take most of the area. Setup counts as met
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
u_sched        258 of 3,211     -195      0 of 3,251       23
u_link         222 of 16,933    -158      9 of 33,092      -79
u_admission    1 of 5,047       -4        11 of 8,195      -139
u_icrc         0 of 2,734       110       0 of 3,945       98
u_csr_pm       0 of 8,535       281       0 of 26,018      213
u_buf          0 of 21,524      908       0 of 21,568      1,449
u_pfc          0 of 461         1,074     0 of 1,834       446
u_parser       0 of 1,261       1,176     0 of 2,026       1,199
u_ingress      0 of 2,227       1,408     0 of 5,771       421
Output ports   0 of 935         1,559     0 of 1,289       1,534
=============  ===============  ========  ===============  ========

The worst path of each unit with negative slack follows. Depth counts the
cells between the launching register and the endpoint, and names are within
the unit's instance.

=============  =====  ======  =================================  ===================================  ==========================================
Unit           Build  Slack   Start                              End                                  Logic
                      (ps)
=============  =====  ======  =================================  ===================================  ==========================================
u_sched        KP1    -195    ``u_buf.u_out.bf_side_s3[105]``    ``u_sched.u_fmt.sc_hold_data_s1``    Depth 54. The L3 offset of the first
                                                                                                      cell, bit 105 of the read sideband,
                                                                                                      selects the bytes of the CE rewrite,
                                                                                                      and the checksum update (21 full
                                                                                                      adders, a fan-out of 41) feeds the
                                                                                                      held beat in the same stage.
u_link         KP1    -158    ``u_queue.valid_q[3]``             ``u_queue.g_bank[6].u_dram``         Depth 50. Queue state, through the
                                                                 ``.fwd_kept_q``                      scheduler's pick, to the forward
                                                                                                      choice of a bank's descriptor write
                                                                                                      buffer (a fan-out of 91).
u_link         KP4    -79     ``u_queue.valid_q[22]``            ``u_queue.g_bank[6].u_dram``         The same path into the descriptor
                                                                 ``.u_ram.g_macro.read_q``            memory's read enable.
u_admission    KP4    -139    ``u_qpctx.qc_he_s2[4]``            ``u_ecn.ec_q_high_s3[22]``           The queue's ECN minimum and slope are
                                                                                                      selected by the queue number in the
                                                                                                      same stage as the subtract and the
                                                                                                      first half of the multiply.
u_admission    KP1    -4      ``u_qpctx.qc_he_s2``               ``u_ecn.ec_q_high_s3``               As in KP4.
=============  =====  ======  =================================  ===================================  ==========================================

The ten worst paths of each unit, with every cell, are in
``build/synth/<run>/units/``.

Admission pipeline
==================

Alone, the admission pipeline meets the clock by the estimate (29 ps in KP1
and 17 ps in KP4) and misses it by the fan-out figure (-147 ps and -24 ps).
These worst paths run from the bypass flag of the counters selected a cycle
early, ``u_admit.ad_byp_floor_s2``, to ``u_admit.ad_shared_total``. In the whole
design the same path meets the clock, and the worst admission path is the
queue's ECN product given above. The ECN multiply is split over two stages,
with the two partial products registered between them.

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
KP1    338    39,500       3,917                9.0%
KP4    902    69,142       5,319                7.1%
=====  =====  ===========  ===================  ==========

The figures were read from the netlists of ``make synth-kp1`` and ``make
synth-kp4``. The holding registers of the RAM wrappers are clocked only in the
cycle after a read, and every entry of ``kp_fifo`` only in the cycle it is
written. Most of the remaining free-running bits are pointers, counters and
valid flags. The figures under Results and Units were measured before these
registers were gated and have not been measured again since.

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

Checks
======

Synthesis refuses a combinational loop, and all four runs completed. The only
latch cells in the netlists are the ``ICGx1_ASAP7_75t_R`` cells of
``kp_clock_gate`` (338 in KP1 and 902 in KP4, from ``make synth-kp1`` and
``make synth-kp4``), and ``make synth`` fails on any other.

Not run
=======

No layout was made, so no figure above is a post-layout slack. Hold, the fast
corner, power and an equivalence check of the netlists against the RTL were
not run.
