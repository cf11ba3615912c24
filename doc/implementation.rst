==============
Implementation
==============

Both builds are synthesized whole and flat at 333 MHz against the ASAP7 RVT
standard cells of the slow corner (SS) and the ``fakeram7_2048x39`` and
``fakeregfile_64x64`` macros, which the RAM wrappers place for arrays over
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
Input delay            max 600, min 50     Every input but ``clk`` is taken
                                           as synchronous to ``clk``. The
                                           neighbours are taken to use a fifth
                                           of the cycle. The minimum is a
                                           clock-to-output at the fast corner.
                                           Until the clock tree exists, both
                                           refer to ``clk_io``, a virtual copy
                                           of ``clk``.
Output delay           max 600, min 50     As for inputs, on every output,
                                           against ``clk`` itself
Port delays in layout  the same values,    From the clock tree on, the layout
                       moved onto a        refers every port delay to the
                       register's clock    clock pin of the reset
                       pin                 synchronizer's last register
                                           (Layout)
``rst_n``              false path from     At the top it only clears the reset
                                           synchronizer. A unit built alone
                                           times it as an input, since it then
                                           stands for the synchronized reset.
``qreqn``              false path from     It comes from the clock controller,
                                           which is not synchronous to ``clk``,
                                           and enters a synchronizer only.
``qactive``            false path to       It is driven without a clock
                                           (Interface specification, Power
                                           management), and the clock
                                           controller synchronizes it.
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

=====  =======  =========  ===========  ========  =========  ========  ========
Run    Cells    Registers  Area (um2)   Estimate  Pin loads  Fan-out   Fan-out
                                        (ps)      (ps)       WNS (ps)  TNS (ps)
=====  =======  =========  ===========  ========  =========  ========  ========
KP1    179,775  57,964     582,782      339       867        187       0
KP4    276,721  85,401     616,169      142       835        21        0
=====  =======  =========  ===========  ========  =========  ========  ========

Both rows come from ``make synth-kp1`` and ``make synth-kp4`` on the RTL that
the layouts, the equivalence checks and the clock-gate tables of this release
were taken from. Moving the read check of ``kp_buf`` onto the library's SECDED
modules left the KP4 netlist the same to the byte and changed the KP1 one.
Forming the encoder's check bits with the syndrome module afterwards left
both netlists the same to the byte. The ``fakeram7_2048x39`` and ``fakeregfile_64x64`` macros
take most of the area. The admission pipeline was not synthesized alone on
this RTL. Both builds meet the clock by both figures, but KP4 keeps less than
the 150 ps that the layout needs as margin, by both figures, on the paths
below (a known issue). Only the routed layout (Layout, Results) decides
sign-off timing.

Paths within about 200 ps of the clock moved by up to that much between runs
on nearly the same RTL. The held-cell count of ``u_link`` in KP4 gave 205 ps,
0 ps and 18 ps by the fan-out figure in three runs of nearly the same RTL, and
the worst ``kp_link`` path of KP1 was between -161 ps and 350 ps over six runs
while the free lists were changed. A figure near zero can therefore change
sign on an unrelated edit. Paths within 150 ps of the clock on either figure
were taken apart in two rounds (Timing structure) until only those below were
left.

=====  ==========  =======  ===========================================  ===========================================
Build  Figure      Slack    Path                                         Reason it is left
                   (ps)
=====  ==========  =======  ===========================================  ===========================================
KP4    Estimate    142      ``u_buf.u_sleep.bf_awake_q`` to the link     The awake flags of the buffer unit pick the
                            write buffer, ``u_link.g_bank[2].u_lram``    write bank, whose free list gives the row
                                                                         that the link write of the arriving cell
                                                                         carries, all in one cycle
KP4    Fan-out     21       ``u_link.g_bank[2].u_free.alloc_q`` to the   The same allocation, from the free list's
                            link write buffer of another bank,           allocated row through the bank pick into
                            ``u_link.g_bank[0].u_lram.buf_data_q``       the write buffer of the previous cell's bank
=====  ==========  =======  ===========================================  ===========================================

Units
=====

Endpoints are grouped by the unit that holds them, so a path that starts in
another unit is listed under the unit where it ends. The figures are those of
the fan-out column above.

=============  ===============  ========  ===============  ========
Unit           KP1 failing      KP1 WNS   KP4 failing      KP4 WNS
               endpoints        (ps)      endpoints        (ps)
=============  ===============  ========  ===============  ========
u_link         0 of 16,873      306       0 of 32,692      21
u_admission    0 of 8,635       187       0 of 12,363      259
u_icrc         0 of 2,714       670       0 of 3,933       519
u_ingress      0 of 3,809       555       0 of 10,611      727
u_csr_pm       0 of 11,230      781       0 of 27,714      514
u_sched        0 of 12,332      634       0 of 12,406      858
u_parser       0 of 1,261       1,113     0 of 2,026       792
u_pfc          0 of 461         1,135     0 of 1,834       412
u_buf          0 of 21,548      1,209     0 of 21,592      1,220
Output ports   0 of 930         1,967     0 of 1,286       1,813
=============  ===============  ========  ===============  ========

No endpoint fails. The ten worst paths of each unit, with every cell, are in
``build/synth/<run>/units/``.

Timing structure
================

The paths that missed the clock with wire loads by fan-out, or came within
150 ps of it on either figure, were taken apart in the RTL as follows. None of
these changes alters what is seen at the ports.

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
                       and port are taken from a one-hot class. The pick also leaves as
                       one bit per queue (``sc_deq_pick``).
Deficit replenish      Each class sums its deficit for every outcome of the cycle from
(``kp_sched_arb``)     registers alone (the running round, a new round, a reset deficit
                       and a strict class), both for the next deficit and for the one a
                       new round would give, and forms the sign flags of each sum. The
                       strict mask and the replenish decision then pick a sum and its
                       flags, so neither passes through an adder.
Queue heads            Each queue's head register is updated from its own bit of the
(``kp_link_queue``)    one-hot pick and its own single-packet flag, so no net of the
                       pick reaches every head. The dequeued head, its bank and the
                       forward check are picked by the same bits with an AND-OR.
Descriptor banks       The read enable of each bank is formed from terms that each queue
(``kp_link_queue``,    keeps ahead of the pick, so the pick selects only the result. The
``kp_link_dram``)      write buffer's next count is formed for a cycle with a read and
                       for one without.
IPv4 header checksum   The 32 header words of a cell are reduced in carry-save form,
(``kp_icrc_csum``)     each group of eight to two rows in the stage after the word mask
                       and the eight rows to two in the next. The per-port accumulator's
                       adder is the only carry chain. The rows are as wide as the
                       accumulator, so their wrap is exact, and the verdict is still
                       ready in stage 6.
Floor split            Each queue forms its released floor count less its floor ahead of
(``kp_admit``,         the stage-1 select, which is an AND-OR, so only one 9-bit add and a
``kp_admit_queue``)    clamp follow it. When the stage-2 charge is to the same queue, the
                       split is formed from the counters and floor registered with the
                       stage-2 operation, which takes the stage-1 queue number off that
                       path. The shared key is the shifted count with ones shifted in,
                       with no carry chain after the select.
Shared key             Each queue forms hu + su - k beside its two release flags. Stage 1
(``kp_admit``,         selects the queue's shared count and that sum by AND-ORs and shifts
``kp_admit_queue``)    each by ALPHA, and the selected flags pick the key last from those
                       two and the key of zero. The release adder no longer waits for the
                       flags, and the shifter follows the select directly.
Admission totals       The shared total and the port headroom bypass pick between sums
(``kp_admit_decide``,  that are each formed whole, by an AND-OR, so that the decision
``kp_admit``)          and the releases meet only at the end.
Free lists             The allocated count and the stack count are formed for every
(``kp_link_free``)     pop, push and RAM access the cycle can bring, from the registers
                       alone, and the late strobes only pick one. The parity of both
                       rows that a spill can take is formed from the push buffer, and
                       the spill index picks one.
Push buffer room       The push buffer's count and its room flag are formed for each net
(``kp_link_free``)     change of the cycle (-2 to +2) from the count register, and the
                       late pushes of the rollback free and the drains after the pop only
                       pick one.
Bank awake flags       Each bank's awake flag is a register set from the next sleep
(``kp_buf_sleep``)     state and a copy of the RAM wrapper's wake timer, so the write
                       bank pick starts from a register. The checker asserts that it
                       equals the wrapper's own flag in every cycle.
Read check             The SECDED syndrome of each lane is formed from the selected
(``kp_buf_out``)       bank word and registered in stage 2 with the data bits, so
                       stage 3 corrects the data and forms the error flags from eight
                       registered bits per lane. The read latency is unchanged. The
                       two halves are the library's ``kp_secded_syndrome`` and
                       ``kp_secded_correct``, which ``kp_secded_dec`` also joins,
                       and the encoder forms its check bits with the same
                       syndrome module over clear check bits.
Held and rollback      The held count is a carry-select sum: the late write, rollback
counts (``kp_link``,   free, result pick and decrement meet only the low 8 bits, whose
``kp_link_roll``)      sum moves the high bits by at most one either way, and the high
                       bits are picked from the register plus or minus one. The low sum
                       is formed for each step of the write and the free. An admitted
                       packet that is still being written leaves the cell of the same
                       cycle out of both its increment and its decrement. The rollback
                       count is formed with and without the cycle's free.
Held count pick        Each low sum of the held count is also formed without the
(``kp_link``)          decrement, for a packet that starts in the cycle of its decision.
                       The sums with a rolled-back packet, and the test for one, are
                       formed from each port's pending record, and every low sum is
                       joined to its high bits ahead. The result pick, the void, the
                       write and, last, the rollback free then pick a whole count, so
                       the late strobes pass only through multiplexers.
Link write buffer      Each entry compares the write pointer, and the pointer after it,
(``kp_link_lram``)     with its own index ahead of time, and the late link write only
                       picks the comparison.
ECN judgement          The queue's minimum, maximum and slope are selected in stage 1 by
(``kp_ecn``)           the stage-1 queue number, and the QP thresholds are taken in the
                       same stage. The product (d - min) * slope is formed as d * slope
                       less min * slope, which stage 3 takes off, so the late depth goes
                       straight into the multipliers. The QP product is split by slope
                       quarters because the QP occupancy arrives late from the QP
                       pipeline's forwarding.
ECN queue depth        The queue's compares with its minimum and maximum and its two
(``kp_admit``,         slope products are formed for the depth before the charge ahead
``kp_ecn``)            and for the forwarded depth, and the forward select only picks
                       the results at the stage-3 registers. The admission unit passes
                       both depths and the select instead of the selected depth.
Statistics counters    Each 64-bit counter is two 32-bit halves. The carry out of the low
(``kp_csr_counter``)   half is registered and added to the high half in the next cycle,
                       for which the counter's clock gate is held open. While the carry
                       is pending the low half is zero and the read value takes the high
                       half from its incrementer, so every cycle shows the whole count.
=====================  ==================================================================

The scheduler's pick and deficit update, the descriptor banks' read enables and
the write buffer's count were shown equal to the previous RTL with Yosys's
equivalence passes (``equiv_make`` and ``equiv_simple``, and ``equiv_induct``
for the pick and the deficit update), for one and four ports. So was
``kp_admit`` with the shared key formed from candidates, for one and four
ports, with the clock-gate wrapper as a black box. The next held count picked
from whole counts was shown equal to the carry-select sum it replaced by a
Yosys SAT proof of the two expressions, for four ports and every input value in
which at most one port's record is popped. The push buffer's next count and
room flag of a free list were shown equal to the previous sum and compare in
the same way, for every count and strobe. The checksum step was compared with
the incremental equation for every checksum value and both ECT codepoints.
These checks were run once and are not part of the repository. The ECN
products, the carry-save checksum, the floor split, the queue heads and the
other counters of the free lists and the link unit are covered by the unit and
top-level tests only. In those tests the admission checker also asserts that
the shared key is formed from exactly one candidate, that this candidate is the
queue's released shared count, and that the key equals that count shifted by
ALPHA, with (su + 1) << -ALPHA less one for a negative ALPHA.

Admission pipeline
==================

``kp_admit`` holds stage 1, the release registers and the forwarding between
the stages. The per-queue and per-port counters are in ``kp_admit_queue`` and
the stage-2 checks, decision, totals and reports in ``kp_admit_decide``. The
functions that both use (release split, floor difference, floor part, shared
key and shared check) are in ``kp_admit_func.vh``, and the widths that all
three modules share are in ``kp_admit_params.vh``.

The bypass split of the admission pipeline reads the floor registered a cycle
earlier with the stage-2 operation. A ``COMMIT`` that changes that queue's
floor in exactly the cycle between the two operations is therefore seen by the
second one a cycle later than by an operation without the bypass.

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
``make cg-tables`` synthesizes both builds and writes both tables.

=====  =====  ===========  ===================  ==========
Build  Gates  Gated bits   Free-running bits    Free share
=====  =====  ===========  ===================  ==========
KP1    360    40,125       4,232                9.5%
KP4    924    69,806       5,543                7.4%
=====  =====  ===========  ===================  ==========

The figures were read from the netlists of ``make synth-kp1`` and ``make
synth-kp4``. The holding registers of the RAM wrappers are clocked only in the
cycle after a read. The FIFOs (``kp_fifo`` and the elastic write FIFO
``kp_buf_fifo``) keep their entries in ``kp_entry_store``, which clocks each
entry only in the cycle it is written. Most of the remaining free-running bits
are pointers, counters and valid flags.

The monitor, ``u_cg_monitor`` in ``kp_top``, adds the total register bits and
the bits whose gate is off in every cycle, so a test takes the gated share of
register-bit cycles over its window from two readings. A gate is counted as
off when its own enable or the enable of any gate above it is low. The monitor
selects the table of its build by ``NUM_PORTS``.

The monitor is bound only in the tests that measure power (``top_power_load``,
``top_bank_sleep``, ``top_kp4_power_load``, ``top_kp4_bank_sleep`` and
``top_kp4_port_gating``), so no other test depends on the tables. Each table
holds a 64-bit digest of the contents of its build's sources and the files they
include, and ``dv/top/unit.mk`` passes the digest of the sources that those
tests compile. The simulation stops at time zero with a message that names
``make cg-tables`` when the two differ, which any change of the RTL causes, and
when the design holds a gate that the table does not. A table entry with no
gate in the design stops the build of the simulation.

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
equiv-<build>`` writes again into ``build/equiv/<build>/in/`` with the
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

==========  ==========  =========  ==============================
Netlist     Result      Wall time  Target
==========  ==========  =========  ==============================
KP1         equivalent  479 s      ``make equiv-kp1``
KP4         equivalent  1,159 s    ``make equiv-kp4``
KP1 routed  equivalent  386 s      ``make equiv-routed-kp1``
KP4 routed  equivalent  1,236 s    ``make equiv-routed-kp4``
==========  ==========  =========  ==============================

Every run ended with exit 0. The routed rows take the final netlist of the
layout (``6_final.v``), with its clock tree, hold buffers and resized cells,
against the same reference and stages, and the layout started from the very
netlist of the row above it. Every row took the RTL as it is on main. The macros compared at their pins number 226 in KP1 and 300 in KP4.
The wall times were measured on an 8-core machine that the other
equivalence runs, the unit tests and, for the KP4 rows, a CI run kept loaded. The routed netlists are those of the layouts
that miss hold (Layout, Results), which does not bear on their logic. With the control rule on, three KP1 runs of an earlier
release had ended with no answer after 17 to 31 minutes.

Gate-level simulation
---------------------

The netlist runs in the sign-off simulator with the ASAP7 RVT cell models,
without timing (specify blocks off, no SDF), and with the models of the two
macros in ``dv/models``, which the RAM wrapper tests also use. The macro models
start with unknown contents. Their outputs go unknown after a write or an
unknown enable and are inverted after a cycle without a read, because the
wrappers read them only in the cycle after a read. An unknown address reads
unknown data, and a write to one makes every word unknown. The test, ``mixed_traffic`` in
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
KP1    passed: 15 packets as the model, the ICRC   311 s       ``make gls-kp1``
       drop, 4 marks and 1 CNP request, one XOFF
       and one XON frame, 20,709 ns simulated
KP4    passed: 57 packets as the model, the ICRC   602 s       ``make gls-kp4``
       drop of each port, 13 marks and 4 CNP
       requests, one XOFF and one XON frame on
       each port, 33,522 ns simulated
=====  ==========================================  ==========  ==================

Both netlists were synthesized from the RTL before the encoder took the
syndrome module, which gives the same netlists to the byte as main, and the wall
times are those of an 8-core machine that the layouts and the equivalence
runs kept loaded. The
routed netlists were not simulated. The same test also runs on the RTL
started from X, with the bound checkers and without the two-state option
(``make gls-rtl-x-kp1`` and ``make gls-rtl-x-kp4``). Both builds pass there,
KP1 in 8 s and KP4 in 19 s.

Before the fixes the KP4 netlist stopped on ``cnp_tvalid`` at X at 13,868 ns,
eight cycles after its first frame began, and the KP4 RTL from X lost 30
packets. The RTL from X was traced to two causes. The rollback list's tail
register has no reset, and the first rollback after reset waited on the link
buffer of the bank it named, which in the RTL from X never cleared
(Design review, D-16). The four-port testbench also left the MAC receive
inputs floating until bring-up (D-15). The failing netlist run was not traced
itself, and the netlist passes after both fixes.

Once the ingress cell queues were added, the KP4 netlist failed again, at
21,083 ns, when the host sink could not read a beat of ``host_tdata``. The
same netlist was run again with a probe on the host port and on the netlist's
nets of three registers. Bytes 48 to 63 of the beat were unknown, all of them
null, and so was bit 95 of ``host_tuser``. The buffer's corrected and
uncorrectable flags had been unknown 11 cycles earlier. The top 16-byte
segment of every cell that ended before it came from a segment register that
was never loaded (D-17). With the unused segments written as zero, the KP4
netlist passes.

Start from X
------------

``x_start_idle`` in the same file starts the netlist with every register and
macro word unknown and no initial values, holds reset for 8 cycles, waits for
the QP memory clear and then idles for 4,000 cycles. From the first falling
clock edge after ``rst_n`` rises it reads every output below once a cycle and
fails on any bit that is X or Z. The same test runs on the RTL with the bound
checkers, once from X as the netlist starts and once from a random two-state
start of ``kp_top``.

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
KP1 netlist from X     passed in 340 s                             ``make xstart-netlist-kp1``
KP4 netlist from X     passed in 416 s                             ``make xstart-netlist-kp4``
KP1 RTL from X         passed in 12 s                              ``make xstart-rtl-x-kp1``
KP4 RTL from X         passed in 14 s                              ``make xstart-rtl-x-kp4``
KP1 RTL, random        passed in 13 s                              ``make xstart-rtl-kp1``
two-state start
KP4 RTL, random        passed in 14 s                              ``make xstart-rtl-kp4``
two-state start
=====================  ==========================================  ===========================

The RTL runs took the RTL as it is on main, and the netlist runs the
netlists above, which are those of main to the byte.

Before the fixes both netlists and both RTL builds from X left ``host_tlast``
unknown until the first packet left, because the last bit of the host output
register had no reset (Design review, D-14). That bit is now
reset, and the data, keep and user bits of the register keep none. KP4 also
left ``qactive`` unknown from 4,099 cycles after reset, because the testbench
left the MAC receive inputs floating until bring-up and ``qactive`` follows
``mac_rx_tvalid`` without a register (D-15). A two-state start cannot show an
X or a Z, so the two-state runs show only that the control outputs settle and
the bound checkers hold from a random start.

Checks
======

Synthesis refuses a combinational loop, and all four runs completed. The only
latch cells in the netlists are the ``ICGx1_ASAP7_75t_R`` cells of
``kp_clock_gate`` (379 in KP1 and 936 in KP4, from ``make synth-kp1`` and
``make synth-kp4``), and ``make synth`` fails on any other.

Layout
======

Each build is laid out whole by the stock OpenROAD flow scripts for ASAP7,
with the router in place of OpenROAD, from the netlist of ``make
synth-<build>`` and ``syn/kp_top.sdc``. ``make pnr`` runs both builds one
after the other, and ``make pnr-kp1`` and ``make pnr-kp4`` run one. The
settings of both builds are in ``syn/config.mk``, and the commands are in
``tools/``.

==========================  ==============================  ===============================
Setting                     Value                           Reason
==========================  ==============================  ===============================
``CORNER``, ``CORNERS``     ``WC``, ``WC BC``               Setup and hold are timed at the
                                                            slow corner (SS, 0.63 V,
                                                            100 C) and the fast one (FF,
                                                            0.77 V, 25 C)
``WC_LIB_FILES``,           the corner's cells and          The macros have one library,
``BC_LIB_FILES``            ``ADDITIONAL_LIBS``             which serves both corners
``ADDITIONAL_LEFS``,        ``fakeram7_2048x39``,           The macros of the RAM wrappers
``ADDITIONAL_LIBS``         ``fakeregfile_64x64``
``GDS_ALLOW_EMPTY``         ``fake.*``                      The macros have no layout
``CORE_UTILIZATION``        50, aspect ratio 1              The macros hold over 95% of
                                                            the cell area and need room
                                                            for their channels
``MACRO_PLACE_HALO``        6 2                             A channel of 6 um in front of
                                                            the pins, which sit on one
                                                            edge of each macro
``MACRO_ROWS_HALO_X``,      6, 2                            Rows and supply straps are
``MACRO_ROWS_HALO_Y``                                       kept out of the pin channels
``PLACE_DENSITY``           0.60                            The platform's value
==========================  ==============================  ===============================

The macros are placed by the flow's macro placer, which gives each macro its
halo on the pin side only and sets the other sides 0.135 um apart. The reset
net leaves synthesis unbuffered, with a fan-out in the tens of thousands, so
the recovery and removal checks are turned off for the floorplan and
placement (``syn/pnr_data_pins.tcl``), and placement buffers the net. They are
turned on again before the clock tree is built (``syn/pnr_clock_tree.tcl``),
and every stage after that, and the sign-off figures, time them. The hook that
turned them on in the earlier layouts was named by a variable that this
version of the flow does not read, so those layouts never timed them, and the
layout check now fails a layout whose sign-off report does not.

The same hook moves every port delay onto the clock pin of the reset
synchronizer's last register (``u_reset_sync.g_stage[1]``), an ungated
register of the block, with the values of the port budget. The registers of
the neighbours that drive the inputs and take the outputs are taken to sit at
the end of a clock tree like the block's own, at that register's depth, so
that the launch and capture edges at the ports carry its propagated latency at
each corner. The skew between a neighbour's register and this one is taken as
zero: the spread of the block's own leaves (about 290 ps at the slow corner in
KP4) is not added to the port delays.

The earlier layouts gave the inputs a virtual clock, ``clk_io``, with one
fixed source latency (550 ps early, 1,200 ps late) for both corners, and timed
the outputs against ``clk`` with no latency. The tree's latency at the fast
corner is about 60 % of that at the slow one, so at the slow corner every
register fed from a port was timed against a launch some 600 ps before its own
clock, and the hold repair put a delay line of that length in front of it. In
the first KP4 layout on the 64-deep tiles those lines left every input path
that carried logic failing setup after routing (Results). The port delay
trial below compared the two before the second layouts.

After the final report, ``syn/pnr_report.tcl`` writes the cell, area, slack
and routing figures of the layout together with the findings of the timing
tool's own ``check_setup`` (ports without an input or output delay and
endpoints without a timing check, each with its objects), and the violators of
``report_check_types``. ``syn/pnr_check.py`` reads these, the router's DRC
report and its log, and fails on a missing report, section or figure and on a
line that it cannot parse. A layout passes when the flow finished, no net is
left unrouted, the router reports no DRC violation, setup and hold slack are
not negative at either corner with propagated clocks and extracted
parasitics, ``check_setup`` finds no port but ``clk`` without a delay and no
unconstrained endpoint, and every timing exception of the SDC has a comment
above it. ``check_setup`` tells a port with no delay from one with a delay,
not a minimum from a maximum, and the SDC gives every data port both in one
place.

Macro trials
------------

The register files were chosen by small layouts, run outside the repository
with the flow, settings and hooks above. Each harness held one or two
instances of one macro with a register on every macro pin (a few hundred
cells), in a die of 44 to 68 um on a side (54 by 184 um for
``fakeram7_2048x39``), synthesized with the script and the SDC rules of
``make synth`` and laid out with ``NUM_CORES`` at 2. Each run took one to two
minutes. The pin-access trial set ``VIA_IN_PIN_MIN_LAYER`` and
``VIA_IN_PIN_MAX_LAYER`` to M4, which the flow passes to pin access and to
detailed routing.

=========================  =========  ==========  =====  ================  ================
Macro                      Instances  Die (um)    DRC    Setup WNS, WC     Hold WNS, BC
                                                         (ps)              (ps)
=========================  =========  ==========  =====  ================  ================
``fakeregfile_128x64``     2          54 x 60     627    no final report   no final report
The same, via in pin M4    2          54 x 60     627    no final report   no final report
``fakeregfile_64x64``      2          54 x 54     0      2,174.7           1.05
``fakeregfile_32x46``      2          44 x 40     0      2,184.3           0.97
``fakeram7_2048x39``       1          54 x 184    0      2,154.4           15.5
``fakeram7_256x32``        2          54 x 68     0      2,172.0           13.8
``fakeram7_256x34``        2          54 x 68     0      2,141.8           7.3
``fakeram7_128x64``        2          68 x 48     0      2,182.3           16.4
=========================  =========  ==========  =====  ================  ================

Every net was routed in every run. All 627 violations of the 128x64 file lie
within 0.2 um of its pins, nearly all on M4, and the pin-access setting left
the routed result unchanged. The two runs stopped at the final report's
extraction, which refuses the 80 shorts among them. The M4 supply bars of the
64x64 and 32x46 files begin 0.096 um inside the pin edge, against the macro's
M4 obstruction, where those of the 128x64 file begin at 0.048 um and end
beside its pins. The ``fakeram7`` shapes have the same bars as the 128x64
file but an obstruction that covers the whole macro. This reading comes from
the LEF files and was not tested further. The harness drove ``wmask_in`` from
registers, which the RAM wrapper ties high, and each run used one seed and the
macro placer's own positions.

The one-read one-write wrapper therefore tiles from ``fakeregfile_64x64``,
and the host output buffer, which needed 16 entries, was moved into gated
flops.

Port delay trial
----------------

Run outside the repository on the KP4 netlist of ``make synth-kp4``, with the
settings above: the floorplan and placement once (5 min 29 s with
``NUM_CORES`` at 4), then the clock tree stage twice from that placement with
``NUM_CORES`` at 2 (13 and 14 minutes), once with the fixed latency of
``clk_io`` (A) and once with the input delays on the clock pin of the reset
synchronizer's last register (B). In B the outputs stayed against ``clk``. B
was then taken through global routing with one core.

=================================================  ==================  ==================
Figure, after the clock tree stage                 A (fixed latency)   B (register pin)
=================================================  ==================  ==================
Clock latency at register pins, slow corner        1,122 to 1,383 ps   1,375 to 1,665 ps
Clock latency at register pins, fast corner        644 to 895 ps       748 to 1,045 ps
Endpoints with hold violations before the repair   1,681               2,250
Hold buffers inserted                              12,933              8,973
Shortest path from an input, slow corner           689 ps              69 ps
                                                   (``mac_rx_tdata``   (``pfc_tready``
                                                   to the ingress,     to the PFC
                                                   mostly hold         transmit logic,
                                                   buffers)            no hold buffer)
Setup WNS, slow corner                             -1,035 ps           -1,004 ps
Hold WNS, slow / fast corner                       18.6 / 9.2 ps       16.3 / 4.4 ps
=================================================  ==================  ==================

The setup misses of both lie on the read check of ``kp_buf`` from the bank
macros, which the repair after global routing closes in both builds. In B the
reference register's clock arrived at 1,434 to 1,479 ps at the slow corner and
812 to 837 ps at the fast one, so the inputs needed no delay line at either
corner. B's tree came out about 250 ps longer than A's; the trial does not
tell whether the port delays or the run's other inputs caused that. After
global routing B kept 38.69 ps of setup slack at the slow corner on an output
(``pfc_tdata[211]``, timed against ``clk`` with no latency) and 17.63 ps of
hold slack. The hold repair after global routing inserted 27,711 buffers, of
which about 20,000 came after its worst hold slack was already above zero:
at a hold margin of 0 it still adds delay where hold is met by only a little.

The outputs were then moved onto the same register pin as the inputs, since
against ``clk`` with no latency they lose the tree's whole insertion delay in
setup, and were B's worst setup path. The whole layouts of both builds were
run with that (Results).

Results
-------

Both builds were laid out whole with ``make pnr-kp1`` and ``make pnr-kp4``
from the netlists of the synthesis table above, at the same time, with
``NUM_CORES`` at 3 (KP1) and 4 (KP4) on an 8-core machine that the
equivalence and gate-level runs shared for part of the time. The figures come
from ``syn/pnr_check.py`` over the flow's final reports, with propagated
clocks and extracted parasitics. This is the second layout of each build on
the 64-deep tiles, and the first with the port delays on the register pin.

==========================  ====================  ====================
Figure                      KP1                   KP4
==========================  ====================  ====================
Standard cells, macros      265,223, 226          402,497, 300
Die (um)                    1,088.8 square        1,119.5 square
Signal nets left unrouted   0 of 286,245          0 of 438,667
Router DRC violations       0                     0
Setup WNS, slow corner      681.52 ps             289.84 ps
Hold WNS, slow corner       -2.14 ps              -45.08 ps
                            (TNS -2.14 ps)        (TNS -2,056.56 ps)
Setup WNS, fast corner      1,629.10 ps           1,486.42 ps
Hold WNS, fast corner       12.07 ps              -26.75 ps
                                                  (TNS -800.55 ps)
Hold buffers, clock tree    3,706, 24,375         8,767, 28,523
stage and global routing
Ports without a delay       none but ``clk``      none but ``clk``
Unconstrained endpoints     none but the first    none but the first
                            register of the       register of the
                            ``qreqn``             ``qreqn``
                            synchronizer          synchronizer
Wall time                   23 min 53 s           35 min 36 s
Verdict                     fails on hold         fails on hold
==========================  ====================  ====================

Both builds route every net with no router DRC violation and meet setup at
both corners, KP4 by 289.84 ps where the first layout missed by 192.49 ps. Both
miss hold after detailed routing, on paths that the repair after global
routing had left met. In KP1 one endpoint misses, a bit of entry 11 of the
buffer's elastic write FIFO (``u_buf.u_wr.u_fifo``), by 2.14 ps at the slow
corner. In KP4, 57 endpoints miss: 56 bits of the held metadata register of
the scheduler's formatter (``u_sched.u_fmt.sc_hold_meta_s1``) and one of its
rewrite stage, fed through one gate from the read check's output stage of
``kp_buf`` (``u_buf.u_out.bf_side_s3``). Launch and capture sit behind two
different clock gates, and the capture clock arrives 129 ps after the launch
at the slow corner. These are the second layouts of both builds on the new
arrangement, so the misses are listed as known issues with these figures.
The best KP1 figures remain those of its first layout, on the RTL before the
read check used the library's SECDED modules and with the fixed port latency:
setup 4.94 ps and hold 0.89 ps at the slow corner, 716.24 ps and 5.14 ps at
the fast one, a pass. The best KP4 figures are those above; its first layout
ended with setup -192.49 ps and hold -20.62 ps at the slow corner.

Post-route repair trial
-----------------------

The flow ends its timing repairs after global routing, so nothing repairs
what detailed routing changes. A trial outside the repository loaded copies of
both routed designs above (``5_2_route.odb``, before fill) in the flow's own
set-up, extracted them with the platform's extraction rules (KP1 hold -2.20
ps, KP4 hold -45.21 ps at the slow corner, within 0.1 ps of the final
reports), and ran the router's own post-route repair command
(``tools/README.rst``, Layout) with the same extraction rules and its
defaults otherwise, with two threads.
It repairs on extracted parasitics, routes the changes again and keeps a
round only if it helps.

=============================  ====================  ====================
Figure after the repair        KP1                   KP4
=============================  ====================  ====================
Rounds kept                    1                     2 (a third undone)
Hold buffers inserted          1,166                 1,456 in round 1; in
                                                     round 2, 14 slew
                                                     buffers and 16 resized
                                                     cells
Router DRC after the last      0                     0
kept round
Setup WNS, slow / fast corner  683.13 / 1,629.23 ps  153.18 / 1,419.84 ps
Hold WNS, slow / fast corner   41.16 / 19.57 ps      18.87 / 5.39 ps
Wall time                      2 min 54 s            12 min 49 s
=============================  ====================  ====================

Both designs then met setup and hold at both corners on the trial's own
extraction. The trial did not take them through fill and the final report,
and the flow does not run this step: adding it as a hook after detailed
routing (``POST_DETAIL_ROUTE_TCL``) and laying out both builds again is the
next step for the hold misses above.

The first KP4 layout on the 64-deep tiles, with the fixed port latency,
routed clean and failed setup by 192.49 ps at the slow corner (TNS
-5,291.59 ps), hold by 20.62 ps there and by 5.45 ps at the fast corner. Every
failing setup endpoint was fed from an input port through a chain of hold
buffers: the worst, from ``mac_rx_tvalid[1]``, carried 44 of them, about
1.7 ns at the slow corner. Its repair after global routing inserted 26,691
hold buffers, after 12,933 in the clock tree stage.

A trial layout of KP4, run outside the repository on an earlier RTL with the
64-deep register files and without any port latency, routed with no DRC
violation and no open net and failed setup by 110.15 ps at the slow corner,
on the inputs of the PFC transmit logic.

The earlier layouts, with the 128-deep register files, ended detailed routing
with 5,059 to 6,952 violations, nearly all at the register-file pins (Macro
trials), and reached no final report.

Coverage
========

Line and branch coverage is measured by Verilator in every run of ``make test``
and merged over both builds and every unit and top-level test by ``make
coverage`` (``tools/README.rst``, Coverage). A line is a source line of a
procedural block under ``rtl/``, and a branch is an arm of an ``if``, a
``case`` or a conditional operator. The checkers and testbenches are not
counted. The targets are 90 % of lines and 90 % of branches.

Points that no traffic at the ports can reach are excluded in
``dv/coverage/exclusions.txt``, each with its reason. The entries by unit:

=============  =======  ===========================================================================
Unit           Entries  Excluded
=============  =======  ===========================================================================
``include``    6        the SECDED column function, which runs only at elaboration
``kp_csr_pm``  1        the default arm of the queue register write, whose word the decoder refuses
=============  =======  ===========================================================================

The cover points of the test plan are covergroups in ``dv/checkers/*_cov.sv``,
bound into ``kp_top`` and its units and compiled into the top-level models
only. Their minimum hits are in ``dv/coverage/cover_points.txt``.

The figures below are the report of ``make coverage`` in a clean-clone run of
``.ci/run``, over every unit and top-level test of both builds, on the RTL
as it is on main.

================  ============  =======  ============  =======
Unit              Lines         Share    Branches      Share
================  ============  =======  ============  =======
``kp_admission``  14 of 14      100.0 %  4 of 4        100.0 %
``kp_admit``      268 of 268    100.0 %  92 of 92      100.0 %
``kp_buf``        133 of 133    100.0 %  54 of 54      100.0 %
``kp_csr_pm``     423 of 423    100.0 %  206 of 206    100.0 %
``kp_ecn``        88 of 88      100.0 %  22 of 22      100.0 %
``kp_icrc``       346 of 346    100.0 %  127 of 127    100.0 %
``kp_ingress``    175 of 175    100.0 %  68 of 68      100.0 %
``kp_link``       449 of 449    100.0 %  198 of 198    100.0 %
``kp_parser``     122 of 122    100.0 %  78 of 78      100.0 %
``kp_pfc``        89 of 89      100.0 %  28 of 28      100.0 %
``kp_qpctx``      186 of 186    100.0 %  75 of 75      100.0 %
``kp_sched``      217 of 217    100.0 %  60 of 60      100.0 %
``lib``           102 of 102    100.0 %  44 of 44      100.0 %
whole             2612 of 2612  100.0 %  1056 of 1056  100.0 %
================  ============  =======  ============  =======

All 155 cover points reached their minimum. The holes of the previous
release were closed by tests (the ingress abort after two cells, the ingress
port disabled on a frame's last beat, a PFC refresh period shorter than a
frame) and by removing logic that no input reaches (the zero fill of the
parser's upper header bytes for a one-cell frame, the write condition of the
register blocks whose clock gate opens only on that write, and the
saturation of the ICRC cell index, since frames are cut at 255 cells).
``build/coverage/holes.txt`` still lists 226 lines with a point that one
instance or parameter set did not reach, which the merged figures count as
reached.

Not run
=======

No layout was run with the post-route repair of the trial above, and no
third layout of either build was run. The routed netlists were checked for
equivalence but not simulated. The netlists of the admission pipeline built
alone were not checked, and the admission pipeline was not synthesized alone
on the present RTL.
