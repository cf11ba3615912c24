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
Output delay           max 600, min -50    Against ``clk`` itself. The minimum
                                           gives the neighbour's register a
                                           hold requirement of 50 ps with no
                                           delay in front of it, so an output
                                           must not change until 50 ps after
                                           the edge, the budget of the inputs
Input driver           an x2 buffer        Every input but ``clk`` is driven
                                           by ``BUFx2_ASAP7_75t_R``, so that
                                           the slew into the block is a
                                           library cell's
Output load            4 fF                About four buffer inputs and a
                                           short wire into the neighbour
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
KP1    198,919  62,936     614,369      377       845        238       0
KP4    318,496  96,290     657,324      202       834        143       0
=====  =======  =========  ===========  ========  =========  ========  ========

Both rows come from ``make synth-kp1`` and ``make synth-kp4`` on the RTL that
frees rolled-back cells from the cell log, the netlists that the layouts, the
equivalence checks and the clock-gate tables were taken from. Each build has
168 ``fakeram7_2048x39`` macros and 74 (KP1) or 172 (KP4)
``fakeregfile_64x64`` macros, and these take most of the area. The admission pipeline built alone (``make
synth-admission_kp1`` and ``make synth-admission_kp4``) meets the clock with
547 ps and 299 ps by the estimate. Both builds meet the clock by every
figure, so ``make synth`` passes. Only the routed layout (Layout, Results)
decides sign-off timing.

=====  ==========  =======  ===========================================
Build  Figure      Slack    Worst path
                   (ps)
=====  ==========  =======  ===========================================
KP1    Estimate    377      the QP pipeline's valid flag,
                            ``u_admission.u_qpctx.qc_valid_s3``, to the
                            shared-pool total,
                            ``u_admission.u_admit.u_decide.ad_shared_total[14]``
KP1    Fan-out     238      an ECN minimum,
                            ``u_admission.u_ecn.ec_q_min_s2[1]``, to the
                            ECN base product,
                            ``u_admission.u_ecn.ec_q_base_s3[30]``
KP4    Estimate    202      ``u_parser.pa_first_s1`` to
                            ``u_parser.pa_cells_s2[4]``
KP4    Fan-out     143      the register port's read address,
                            ``u_csr_pm.u_axil.ar_addr_q[4]``, to its read
                            data, ``u_csr_pm.rd_data_q[8]``
=====  ==========  =======  ===========================================

By the fan-out figure the worst slack of each unit is as follows
(``make synth-kp1``, ``make synth-kp4``). The dequeue depth stage of
telemetry is ``u_sched.u_depth`` and counts under ``u_sched``.

==============  ==========  ==========
Unit            KP1 (ps)    KP4 (ps)
==============  ==========  ==========
u_admission     238         171
u_link          484         236
u_csr_pm        779         143
u_icrc          915         525
u_pfc           1,303       655
u_ingress       955         784
u_sched         684         832
u_parser        977         705
u_buf           1,094       1,255
u_pfc_rx        1,518       1,517
ports           1,899       1,890
==============  ==========  ==========

On the RTL with the registered write bank choice, the carve check set the
verdict of ``make synth`` for a time: the carve hit measured 46 ps short in KP1 until the carve room was
registered (Timing structure, Carve check). Paths within about 200 ps of the
clock moved by up to that much between runs on nearly the same RTL. The
held-cell count of ``u_link`` in KP4 gave 205 ps, 0 ps and 18 ps by the fan-out
figure in three runs of nearly the same RTL, and the worst ``kp_link`` path of
KP1 was between -161 ps and 350 ps over six runs while the free lists were
changed. A figure near zero can therefore change sign on an unrelated edit.

Units
=====

Endpoints are grouped by the unit that holds them, so a path that starts in
another unit is listed under the unit where it ends. The figures are those of
the fan-out column above.

=============  ===============  ========  ===============  ========
Unit           KP1 failing      KP1 WNS   KP4 failing      KP4 WNS
               endpoints        (ps)      endpoints        (ps)
=============  ===============  ========  ===============  ========
u_admission    0 of 9,763       238       0 of 14,890      171
u_link         0 of 19,974      484       0 of 40,277      236
u_pfc          0 of 461         1,303     0 of 1,834       655
u_icrc         0 of 2,714       915       0 of 3,933       525
u_ingress      0 of 3,970       955       0 of 11,259      784
u_csr_pm       0 of 13,000      779       0 of 34,677      143
u_parser       0 of 1,263       977       0 of 2,028       705
u_sched        0 of 12,524      684       0 of 12,600      832
u_buf          0 of 22,504      1,094     0 of 22,550      1,255
u_pfc_rx       0 of 648         1,518     0 of 2,592       1,517
Output ports   0 of 939         1,899     0 of 1,319       1,890
=============  ===============  ========  ===============  ========

No endpoint fails by this figure in either build. The ten worst paths of each
unit, with every cell, are in ``build/synth/<run>/units/``.

Timing structure
================

The paths that missed the clock with wire loads by fan-out, or came within
150 ps of it on either figure, were taken apart in the RTL as follows, and
so was the bank address path that the KP4 layout left short (Layout, Bank
access stage). None of these changes alters what is seen at the ports but the
bank access stage, which delivers packets to the host one cycle later.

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
                       flags, so neither passes through an adder. A class whose quantum
                       is 0 takes the reset deficit while its deficit is positive, and
                       the quantum also gates its pick, because its flags still show
                       the old credit in the cycle a write of 0 lands.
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
Carve check            The room left in the port's carve is formed in stage 1, CARVE less
(``kp_admit``,         the port's carve count, both for the count after this cycle's
``kp_admit_decide``)   releases and for the count with a carved charge of the same port
                       one stage ahead, and each is registered with its sign. Stage 2
                       compares the cell count with the selected room, so the carve hit
                       takes one carry chain, not an add and a compare, on its way to
                       the select of the shared total. The outcome is the same for every
                       count, because the sum of the count and the cells stays within
                       CARVE exactly when the room is not negative and holds the cells.
Free lists             The allocated count, the head count and the pair count are formed
(``kp_link_free``)     for every pop, push and RAM access the cycle can bring, from the
                       registers alone, and the late strobes only pick one. The parity
                       of every row that a spill can take is formed from the push
                       buffer, and the head's take picks one pair.
Push buffer            The push buffer's count is formed for a cycle with a pop and one
(``kp_link_free``)     without and for none, one or two pushes, from the count register,
                       and the late pushes and the pop only pick one. It has no room
                       flag, because it never holds more than three rows.
Bank awake flags       Each bank's awake flag comes from the RAM wrapper's own wake
(``kp_ram_sp``)        timer, as a register set from the next count and gated by the
                       sleep state. The checkers assert the wake time from a history of
                       the sleep state.
Write bank choice      The choice takes its candidates from two registers formed a
(``kp_buf_sleep``,     cycle ahead, not through the sleep register, whose fan-out
``kp_buf_wr``,         reaches every register of the pointer memories. The sleep unit
``kp_link``,           registers the next cycle's awake flags from the next sleep state
``kp_link_free``)      and three cycles of sleep history, which spans the wake time as
                       the RAM wrapper counts it. Each free list forms whether its head
                       cache holds a row in the next cycle, for a cycle with a pop and
                       one without, and the link unit registers the flags from these.
                       Each free list also registers its free flag from the picks
                       of its allocated count, because the flag starts the no-free test,
                       which reaches the link write buffers through the write result.
                       The read mask, the FIFO pressure and the port reject stay live,
                       and each comes from a register. A write never reaches a sleeping
                       or waking bank, because the awake register of a cycle is formed
                       from the sleep state of that cycle and of the four before it, so
                       it is low in every cycle in which the bank is asleep or waking.
                       The checker asserts that it equals the wrapper's awake flag in
                       every cycle, and that every write goes to an awake bank. By the
                       fan-out figure the room flag of bank 7's free list went from
                       -7 ps to 665 ps in KP1 and has 765 ps in KP4, and the paths
                       through the choice now start at the read request register, with
                       342 ps (KP1) and 476 ps (KP4) at the link write buffers (``make
                       synth-kp1``, ``make synth-kp4``).
Read check             The SECDED syndrome of each lane is formed from the selected
(``kp_buf_out``)       bank word and registered in stage 2 with the data bits, so
                       stage 3 corrects the data and forms the error flags from eight
                       registered bits per lane. The read latency is unchanged. The
                       two halves are the library's ``kp_secded_syndrome`` and
                       ``kp_secded_correct``, which ``kp_secded_dec`` also joins,
                       and the encoder forms its check bits with the same
                       syndrome module over clear check bits.
Bank access stage      The write bank choice, the read fire and the row of each bank are
(``kp_buf``,           registered, and the macros take them in the next cycle, with the
``kp_buf_wr``,         written code word held for that cycle, so their address, enable
``kp_buf_out``)        and write pins are driven from registers and the choice ends at
                       the stage and the free lists. Reads and writes both take the
                       stage, so the banks see them in the order of the choice. Read
                       data leaves four cycles after the read fires, one more than
                       before, so packets reach the host one cycle later (Layout,
                       Bank access stage).
Held and rollback      The held count is a carry-select sum: the late write, rollback
counts (``kp_link``,   free, result pick and decrement meet only the low 8 bits, whose
``kp_link_roll``)      sum moves the high bits by at most one either way, and the high
                       bits are picked from the register plus or minus one. The low sum
                       is formed for each step of the write and the free. An admitted
                       packet that is still being written leaves the cell of the same
                       cycle out of both its increment and its decrement. The rollback
                       free comes from a register.
Held count pick        Each low sum of the held count is also formed without the
(``kp_link``)          decrement, for a packet that starts in the cycle of its decision.
                       The sums with a rolled-back packet, and the test for one, are
                       formed from each port's pending record, and every low sum is
                       joined to its high bits ahead. The result pick, the void, the
                       write and, last, the rollback free then pick a whole count, so
                       the late strobes pass only through multiplexers.
Link write buffer      Each entry compares the write pointer with its own index ahead of
(``kp_link_lram``)     time, and the late link write only picks the comparison.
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
which at most one port's record is popped. The checksum step was compared with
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

The register block loads the thresholds that stage 1 reads (floor, alpha,
headroom, XOFF and XON, and the ECN thresholds) at the end of the cycle after
a ``COMMIT`` write, and the shared pool, which stage 2 reads, one cycle later,
so one header event sees one whole set in both stages. The floor kept with a
stage-2 operation, from which the bypass split of the next operation on the
same queue is formed, is taken from the floor of the next cycle
(``cs_floor_next``), so it is the floor that the next operation reads. The
checker asserts that the kept floor equals the active floor of the queue in
every cycle with a header in stage 2.

Each queue whose header event is in stage 2 is flagged from a register
(``ad_pp_pending``), and the PFC unit does not let that queue leave XOFF in
that cycle (Interface specification, PFC generation). The flag is set from
stage 1, so the decision does not feed the pause state.

The enqueue depth of a decision (Interface specification, Queue-depth
telemetry) is the depth that the queue judgement of ECN marking reads in stage
2, with the charge of the operation ahead forwarded. ``kp_ecn`` saturates it
to 14 bits and carries it, with the carved bit, in its own stage registers,
which the decision record is formed from. The checker asserts that every
decision carries the saturated occupancy of its queue in the cycle its header
was in stage 2. The cap keeps every queue at 16,128 cells or fewer, so the
saturation is never reached.

The carve check (Interface specification, READ response carve) sits in stage
2 beside the shared check. ``CARVE`` of the header's port is selected in stage
1 and registered, as the headroom is, so it follows the commit rule. The check
is one add of the port's carve count and the charge and one compare, formed
for both candidates of the count (the registered value and the one forwarded
from a carved decision of the same port in the cycle before), and the forward
select comes last. Its hit enters the decision after the cap and before the QP
limit, and it takes no part in the early copy of the shared total except as a
term that clears it. A decision is reported as two charges, one to the pools
and one to the carve. Every forward of the floor, shared, headroom and
occupancy counts and the enqueue report to the PFC unit take the pool charge
only, and the carve counts take the carve charge only (Design review, C4).

Each queue keeps two occupancy counters side by side: ``ad_pp_occ``, the
floor, shared and headroom cells that PFC reads, and ``ad_pp_occ_all``, which
also counts the carve and which ECN, the enqueue depth and the dequeue depth
read (Design review, C6). Releases carry the carved bit of their packet
(``lk_rel0_carve``, ``lk_rel1_carve``). A carved release takes its cells from
the whole occupancy and the port's carve count only, and a release without it
is split headroom, shared, floor as before. A queue keeps no carve count of its
own: its ``carve_used`` is ``ad_pp_occ_all`` less ``ad_pp_occ``, which the
admission checker forms and holds against a shadow of its own. A carved decision clears the QP charge bit
of the decision record, so the QP context is not charged and a failed carved
frame sends no uncharge.

Releases are registered on entry and applied in the next cycle, so a release
that reaches ``kp_admit`` in cycle t is counted in ``ad_pp_occ`` from
cycle t + 2, and a stage-2 charge in cycle t from cycle t + 1. A cell read is
released in the cycle the buffer performs it (``bf_rd_fire``), one cycle
after the walker issues it or later when a bank write holds it. The occupancy
in the cycle after the one in which a first cell is read therefore includes
the release of every cell read before it and not its own. A frame's surplus leaves
``kp_link`` in the cycle after its packet is resolved, together with the
commit, and the packet's first cell is read no earlier than five cycles after
that, so the surplus is always in the counters first. ``kp_link_chk`` asserts
this for every packet, and the link unit tests measured the five cycles with
the scheduler picking each packet as soon as its queue shows it.

Telemetry trailer
=================

The dequeue depth (Interface specification, Queue-depth telemetry) is formed
by ``kp_sched_depth``, which ``kp_sched`` holds as ``u_depth``. A read that
the walker issues can wait in the banks while a write takes its bank, so the
unit keeps a copy of the request that the banks hold, with its first flag and
the packet's stored cells, ``(F + 67) >> 6``. The cycle in which the banks
perform a first cell read (``bf_rd_fire``) is called R below. Stage 1
registers the accounting queue from the release tag (port and received
priority) and the ``TELEM.EN`` bit of the port. Stage 2 selects that queue's
count from ``ad_pp_occ_all`` by the registered index in cycle R + 1, which is the
count with every earlier read released and the packet's own first read not
yet released (Admission pipeline). The scheduler's one-hot pick takes no part
in it. Stage 3 subtracts the stored cells, floors the result at 0 and
saturates it at 16,383, and writes it with the enable into a four-entry queue
in ``kp_sched_fmt``.

=============  =========  ===================================  ====================
Stage          Cycle      Registers                            Clock gate opens on
=============  =========  ===================================  ====================
request copy   issue      first flag, stored cells (9 bits)    a read issued
1              R + 1      queue, enable, stored cells          a first cell read
2              R + 2      count (15 bits), enable, cells       stage 1 valid
queue entry    R + 3      enable, depth (14 bits)              its entry written
=============  =========  ===================================  ====================

The banks deliver a cell three cycles after its read, so a packet's entry is
first in the queue in the cycle its first cell reaches the formatter, and the
formatter takes it with that cell. The queue never holds more than one entry
at the top. Its depth covers the unit tests, whose buffer stand-in sends the
entry up to two cycles ahead of the cell. The formatter's checker asserts that
every first cell finds its entry and that no entry is written into a full
queue.

The formatter keeps the enable and both depths of the packet whose cells it
passes, in registers loaded with the first cell. The depth registers are
clocked only for a stamped packet. The trailer is put in place on the way out
of the held beat, after SECDED correction and the CE rewrite. A last beat ends
the trailer at its byte count. When the last cell holds 1 to 3 bytes, the beat
ahead of it takes the first 4 - b trailer bytes, and a last cell of 4 bytes is
a beat of its own instead of ending the beat ahead of it. ``host_tuser`` bit 93
is set on the first beat from the same enable. Without the enable the held
beat, its byte count and the dropped FCS-only cell are those of release 1.1.

The trailer adds 150 registers to KP1 and 155 to KP4, counted by instance name
in the netlists of ``make synth-kp1`` and ``make synth-kp4``. All of them are
behind ten new clock gates except the nine pointer, count and flag bits of the
entry queue, which ``kp_fifo`` clocks freely. In the same runs, with wire loads
by fan-out, the worst path into the telemetry registers leaves the following
slack.

==================================================  ========  ========
Endpoint                                            KP1 (ps)  KP4 (ps)
==================================================  ========  ========
stage 2 count, through the queue select             2,516     2,317
queue entry, through the subtraction                1,726     1,892
output buffer data, through the trailer bytes       1,341     1,349
clock gate of the request copy                      1,569     1,634
==================================================  ========  ========

The builds met the clock in those runs by a layout estimate of 138 ps (KP1)
and 87 ps (KP4) and by 85 ps and 240 ps with fan-out wire loads, on paths
outside the telemetry logic. The clock-gate tables of the power tests were not
regenerated on this RTL, so the gated share with the trailer on is not
measured here.

Link memories
=============

Each bank of ``kp_link`` has three single-port memories of 2,048 rows, one row
for each cell of the bank, behind ``kp_ram_sp``. Every word carries a parity
bit above its data. The wrapper builds the word from ``fakeram7_2048x39``
tiles side by side, and the bits of the last tile above the word are written
as zero and never read.

==============  ================  ====================================  =====
Memory          Unit              Word                                  Tiles
==============  ================  ====================================  =====
Free list       ``kp_link_free``  24 bits, two rows, each with parity   1
Links           ``kp_link_lram``  15 bits, a cell and parity            1
Descriptors     ``kp_link_dram``  125 bits, as below                    4
==============  ================  ====================================  =====

A queue keeps the descriptor of its tail packet in registers. When a packet
is committed behind it, the old tail's descriptor is written with the new
packet's head cell into the row of the old tail's head cell, so a dequeue
reads the descriptor and the next head in one access.

Each bank's free list keeps a head cache of four rows, a push buffer of four
rows and a stack of row pairs in its RAM, and hands out rows that were never
used from a bump pointer first. The stack uses the lower half of the 2,048
words. In every cycle the head cache takes a whole pair in the cycle after a
refill read, or else one row from the push buffer, and any two further rows in
the push buffer are written to the stack as a pair. Both frees of a cycle, a
cell read toward the host and a cell of the rollback, are therefore always
taken, even into one bank that is not being allocated from, and at most three
rows wait in the buffer. A refill is read only while the push buffer is empty
and the head cache can take the pair, so a spill always has the port. A single
row can wait in the buffer of an idle bank until a pop or another free, and
does not keep the unit busy.

=========  =====================================================
Bits       Descriptor word field
=========  =====================================================
87:0       host metadata, ``host_tuser`` bits 92:5
89:88      IP version
94:90      L3 offset
108:95     enqueue depth
109        carved
123:110    head cell of the next packet of the queue
124        parity
=========  =====================================================

The enqueue depth took the word from 110 bits in three tiles to 124 bits in
four, and the carved bit to 125 bits in the same four tiles (156 bits, of
which 31 are written as zero). The fields of the descriptor are defined once,
as ``KP_PD_*`` in ``kp_records.vh``. The host metadata in a carved packet's
descriptor holds a charged cell count of 0, written at commit, and the
surplus, the uncharge and the walker take the true counts from the pending
packet, never from that field. Each build holds 168 ``fakeram7_2048x39``
macros, four in each descriptor bank (``make synth-kp1``, ``make synth-kp4``).

The rollback (``kp_link_roll``) frees the cells of a failed packet from a log
rather than by following their links. Every written cell is also written to
its port's log, and every resolved packet that wrote cells puts a job in a
queue in resolution order: its port, its cell count and whether it is rolled
back. A committed packet's job only moves its port's free pointer past its
cells, in one cycle. A rolled-back packet's job reads one cell a cycle from the
log, and the cell returns to its free list in the next cycle. The next job is
taken in the cycle of the last read, so one-cell failing frames free a cell in
every cycle. Nothing can refuse the rollback, so it never waits, and the
resolution hands it every packet without a room check. The log and the job
queue are ``kp_ram_lanes`` memories with four 16-bit lanes to a word, so a
write changes one lane through the tiles' write mask.

==========  =========================================  ==========  ==========
Memory      Lane                                        KP1 tiles   KP4 tiles
==========  =========================================  ==========  ==========
Cell log    a cell and parity, 1,024 cells a port       4           16
Job queue   rolled back, port, cells and parity,        4           16
            one entry for each cell of the log
==========  =========================================  ==========  ==========

A port's log holds its cells from the oldest one that a job still needs to
the last one written. Cells are written at most one a cycle over all ports,
and while a job waits the rollback passes at least one cell a cycle, so the
logged cells of all ports do not grow while the rollback has work, and they
never exceed the cells of unresolved packets by more than the few cycles a job
takes to reach the rollback. In KP1 that is at most a frame being written (255
cells at the largest ``MAX_FRAME``) and the cells of the frames waiting for
their decision, about 300 cells. In KP4 a port's jobs can wait behind those of
the other ports, for as many cycles as the cells queued ahead of them, while
the port writes a cell every four cycles at most, which adds about a quarter of
the other ports' cells, so a port's log holds about 550 cells at most. Both
are below the 1,024 cells of a log. The bound is reasoned, not proven. The checker asserts in every test that no
job claims a cell not yet logged (``a_claim_logged``) and that a log never
overwrites a cell a job still needs (``a_log_room``). The job queue holds one
entry for each cell of the logs, and each job takes at least one cell, so it
cannot overflow while the logs do not (``a_job_room``).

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
KP1    460    56,833       6,103                9.7%
KP4    1,087  91,137       5,153                5.4%
=====  =====  ===========  ===================  ==========

The figures were read by ``dv/checkers/cg_table.py``, the script of ``make
cg-tables``, from the netlists of ``make synth-kp1`` and ``make synth-kp4`` on
the RTL of main. The control frame decoder holds the class-enable
byte and the eight pause times of each port behind gates that open only on
the beat that carries them, the pause timers and the stuck watch of each port
sit behind two gates that open while a timer runs, a frame arrives or a watch
runs, and the stuck status of each port behind a gate of its own. The holding registers of the RAM wrappers are clocked only in the
cycle after a read. The FIFOs (``kp_fifo`` and the elastic write FIFO
``kp_buf_fifo``) keep their entries in ``kp_entry_store``, which clocks each
entry only in the cycle it is written, and ``kp_fifo`` clocks its pointers,
count and flags through a gate that opens on a push or a pop. The
formatter's three hold-stage flags sit behind a gate that opens on a load or a
flush, and the queue, cell count and carved bit of the link's counted release
behind a gate that opens on a new release. Most of the remaining free-running
bits are pointers, counters and valid flags of other
units.

The test enable of every gate is the top input ``scan_en``, which every unit
that holds a gate passes down, so a scan shift clocks every register. The
registers behind a gate have no enable of their own, so while ``scan_en`` is
high they load every cycle and the block must be reset afterwards
(Interface specification, Test). ``syn/kp_top.sdc`` sets ``scan_en`` to the
constant 0 for timing, which times every gate on its functional enable, and
synthesis keeps it connected: the ``SE`` pin of every ``ICGx1_ASAP7_75t_R``
cell of both netlists is driven from the port. The bound checkers are held
off from the cycle ``scan_en`` rises until the next reset.

The monitor, ``u_cg_monitor`` in ``kp_top``, adds the total register bits and
the bits whose gate is off in every cycle, so a test takes the gated share of
register-bit cycles over its window from two readings. A gate is counted as
off when its own enable or the enable of any gate above it is low. The monitor
selects the table of its build by ``NUM_PORTS``.

The monitor is bound only in the tests that measure power (``top_power_load``,
``top_bank_sleep``, ``top_kp4_power_load``, ``top_kp4_bank_sleep`` and
``top_kp4_port_gating``) and in the scan enable tests (``top_scan`` and
``top_kp4_scan``), so no other test depends on the tables. Each table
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
KP1         equivalent  110 s      ``make equiv-kp1``
KP4         equivalent  235 s      ``make equiv-kp4``
KP1 routed  equivalent  136 s      ``make equiv-routed-kp1``
KP4 routed  equivalent  258 s      ``make equiv-routed-kp4``
==========  ==========  =========  ==============================

Every run ended with exit 0. The routed rows take the final netlist of the
layout (``6_final.v``), with its clock tree, hold buffers and resized cells,
against the same reference and stages, and the layout started from the very
netlist of the row above it. Every row took the RTL of commit e9f925e. The
macros compared at their pins number 242 in KP1 and 340 in KP4. The wall times
were measured on an 8-core machine that the layouts, the tests and the
gate-level runs kept loaded. With the control rule on, three KP1 runs of an
earlier release had ended with no answer after 17 to 31 minutes.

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
KP1    passed: 19 packets as the model, the ICRC   169 s       ``make gls-kp1``
       drop, 4 marks and 1 CNP request, one XOFF
       and one XON frame, 19 packets stamped,
       CARVE_ADMIT 3 and CARVE_MISS 1
KP4    passed: 73 packets as the model, the ICRC   306 s       ``make gls-kp4``
       drop of each port, 13 marks and 4 CNP
       requests, one XOFF and one XON frame on
       each port, 19 and 18 packets stamped on
       ports 0 and 2, CARVE_ADMIT 3 and 2 and
       CARVE_MISS 1 and 2 on ports 1 and 3
=====  ==========================================  ==========  ==================

Both netlists were synthesized from the RTL of commit e9f925e, and the wall
times are those of an 8-core machine that the layouts and the equivalence
checks kept loaded. The test turns the telemetry trailer on for the even ports and checks
that exactly their packets are stamped, carves READ responses on port 0 of
KP1 and ports 1 and 3 of KP4, and sends eight control frames a port among the
data frames (pause reception). The same
test also runs on the RTL started from X, with the bound checkers and without
the two-state option (``make gls-rtl-x-kp1`` and ``make gls-rtl-x-kp4``), and
on the routed netlists (``make gls-routed-kp1`` and ``make gls-routed-kp4``,
below).

=====  ==========================================  ==========  =========================
Build  Result on the routed netlist                Wall time   Target
=====  ==========================================  ==========  =========================
KP1    passed: 19 packets as the model, the ICRC   250 s       ``make gls-routed-kp1``
       drop, 4 marks, one XOFF and one XON frame,
       19 packets stamped, the carve counts as
       above
KP4    passed: 73 packets as the model, the ICRC   533 s       ``make gls-routed-kp4``
       drop of each port, 13 marks, one XOFF and
       one XON frame on each port, 19 and 18
       packets stamped on ports 0 and 2, the
       carve counts as above
=====  ==========================================  ==========  =========================

The routed netlists hold the clock tree, the hold buffers of the three
repairs and the tie cells of the layout, and run with the same cell models
and without timing.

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
``tx_pause``          transmit pause level, eight bits a port
====================  =============================================

Each run samples the 18 outputs in 8,104 cycles after reset.

=====================  ==========================================  ===========================
Run                    Result                                      Target
=====================  ==========================================  ===========================
KP1 netlist from X     passed in 169 s                             ``make xstart-netlist-kp1``
KP4 netlist from X     passed in 186 s                             ``make xstart-netlist-kp4``
KP1 RTL from X         passed in 5 s                               ``make xstart-rtl-x-kp1``
KP4 RTL from X         passed in 5 s                               ``make xstart-rtl-x-kp4``
KP1 RTL, random        passed in 6 s                               ``make xstart-rtl-kp1``
two-state start
KP4 RTL, random        passed in 5 s                               ``make xstart-rtl-kp4``
two-state start
=====================  ==========================================  ===========================

Every run took the RTL of commit e9f925e, the netlist runs through the
netlists above, with ``tx_pause`` among the outputs watched.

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
``kp_clock_gate`` (394 in KP1 and 997 in KP4, from ``make synth-kp1`` and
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
``PLACE_DENSITY``           0.60 (KP1), 0.50 (KP4)          The platform's value, and for
                                                            KP4 a wider spread after its
                                                            first layout of this netlist
                                                            left shorts in two congested
                                                            channels (Results)
``POST_DETAIL_ROUTE_TCL``   ``syn/pnr_route_repair.tcl``    Setup and hold repair on the
                                                            extracted wires after detailed
                                                            routing (Post-route repair
                                                            trial, Post-route setup trial)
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

An output's minimum delay is -50 ps, so its hold check asks that the output
change no earlier than 50 ps after that register's edge, and an output
register on an early leaf of the tree is held back by the hold repair. A
timing query of the routed designs outside the repository (the flow's final
database, SDC and SPEF, with propagated clocks) of the layouts of commit
e9f925e gave the worst hold slack of the paths to outputs as 128.30 ps (KP1)
and 109.54 ps (KP4) at the slow corner and 52.42 ps and 56.12 ps at the fast
corner, and that of the paths from inputs as 90.64 ps and 62.26 ps slow,
62.62 ps and 45.33 ps fast. The
required times include the reference register's latency, so these checks
are not vacuous. Every input is driven by ``BUFx2_ASAP7_75t_R`` and every
output drives 4 fF in every stage of the flow.

After detailed routing, ``syn/pnr_route_repair.tcl`` extracts the routed
wires with the platform's rules, repairs setup and then hold on the extracted
parasitics, hold with a margin of 15 ps, and routes the changed nets again, incrementally in global
routing and then in detailed routing with the flow's own arguments. The
flow's own repairs end after global routing and work on its parasitics, and
the second layouts of the previous release missed hold only once the wires
were extracted. The extraction refuses a design with shorts, so a layout that
detailed routing leaves with shorts stops in this step, without a final
report.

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
from the netlists of the synthesis table above (RTL of commit e9f925e, which
frees rolled-back cells from the cell log), with ``NUM_CORES`` at 3, both at
once on an 8-core machine that also ran the equivalence checks and planted
faults. The figures come from ``syn/pnr_check.py`` over the flow's final
reports, with propagated clocks and extracted parasitics, and with the output
minimum delay of -50 ps, the input driver and the output load of the
constraints.

==========================  ====================  ====================
Figure                      KP1                   KP4
==========================  ====================  ====================
Standard cells, macros      290,989, 242          441,400, 340
Die (um)                    1,117.8 square        1,156.1 square
Signal nets left unrouted   0 of 313,026          0 of 480,829
Router DRC violations       0                     0
Setup WNS, slow corner      574.14 ps             501.93 ps
Hold WNS, slow corner       45.98 ps              31.87 ps
Setup WNS, fast corner      1,704.02 ps           1,543.01 ps
Hold WNS, fast corner       17.91 ps              15.90 ps
Worst setup path, slow      a release count to    the QP context RAM's
corner                      the shared-pool       read row to the
                            total in              apply stage of the
                            ``u_admission``       QP pipeline in
                                                  ``u_admission``
Worst hold path, fast       the job register of   a cell of a port's
corner                      the rollback to its   accumulator to its
                            job RAM, in           cell queue macro, in
                            ``u_link``            ``u_ingress``
Ports without a delay       none but ``clk``      none but ``clk``
Unconstrained endpoints     none but the first    none but the first
                            register of the       register of the
                            ``qreqn``             ``qreqn``
                            synchronizer          synchronizer
Wall time of the flow       14 min                19 min
Verdict                     passes                passes
==========================  ====================  ====================

Both layouts pass at their first attempt: every net routed, no router DRC
violation, and no negative setup or hold slack at either corner, with
recovery and removal timed. The cell log and the job queue add 8 (KP1) and 32
(KP4) register-file tiles to the macros, and the dies grew by 1.5 um (KP1)
and 6.3 um (KP4) a side.

Layouts of the rollback turns RTL
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The layouts of the RTL with the rollback turns of the QP pipeline and the
rollback queue in front of the splice (commit 728045a), with the present
constraints, passed at their first attempt with KP1 setup 662.93 ps and hold
26.63 ps at the slow corner (1,589.48 ps and 24.55 ps fast), and KP4 setup
395.77 ps and hold 33.91 ps (1,481.51 ps and 18.86 ps fast), in 13 and 18
minutes.

Layouts of the carving RTL
^^^^^^^^^^^^^^^^^^^^^^^^^^

The layouts of the RTL with the registered write bank choice, the carve room
and the DRR quantum rule (commit 4efac49), with an output minimum delay of
+50 ps and no port driver or load, passed at their first attempt with KP1
setup 446.49 ps and hold 45.50 ps at the slow corner (1,556.72 ps and
25.45 ps fast) and KP4 setup 411.96 ps and hold 31.85 ps (1,407.66 ps and
25.82 ps fast), in 41 and 76 minutes.

Carving layouts
^^^^^^^^^^^^^^^

The layouts of the RTL with READ response carving (commit 22cc689) passed at
their first attempt with KP1 setup 396.39 ps and hold 48.02 ps at the slow
corner (1,143.37 ps and 23.19 ps fast), and KP4 setup 475.76 ps and hold
50.31 ps (1,682.67 ps and 18.85 ps fast), in 25 and 23 minutes.

Release 1.2 layouts
^^^^^^^^^^^^^^^^^^^

The layouts of the RTL with the bank access stage, the own-address flag and
queue-depth telemetry (commit f630e8a) passed at their first attempt with KP1
setup 613.06 ps and hold 51.80 ps at the slow corner (1,613.51 ps and 24.79 ps
fast), and KP4 setup 519.68 ps and hold 44.12 ps (1,545.02 ps and 15.19 ps
fast). Their flows took 49 and 53 minutes on a machine loaded by other work.

Release 1.1 layouts
^^^^^^^^^^^^^^^^^^^

The layouts of the RTL with PFC reception gave KP1 setup 453.55 ps and hold
45.01 ps at the slow corner, and KP4 setup 1.91 ps and hold 50.29 ps, each
the second layout of its netlist. The first, with the route repair as it
was before the setup step, gave the same KP1 figures, and KP1's second layout
wrote the same routed netlist to the byte, because its routed wires left no
setup path to repair. The first KP4 layout missed setup by 14.77 ps at the
slow corner on one endpoint, an address pin of a data bank macro
(``u_buf.g_bank[1].u_ram.g_macro.g_tile[14].u_macro``, ``addr_in[9]``), from
the awake flag of another bank's RAM wrapper through the write bank choice.
Its last repair after global routing had left that path 234.09 ps short on
the global-route parasitics, and it met hold and every other check. The
setup step of the route repair was tried on a copy before the second layout
(Post-route setup trial).

The previous release's KP4 layout was the second of its netlist. The first,
with ``PLACE_DENSITY`` at 0.60, ended detailed routing with 26 violations on M4 to
M6 (18 shorts), all in two vertical channels near the top centre of the die
(x 577 and 603 um, y 925 to 950 um), where global routing had left 112 edges
short of tracks. The route repair then stopped, because the extraction
refuses a design with shorts, so that layout has no final report. The second
spread the cells with ``PLACE_DENSITY`` at 0.50, chosen from the congestion
report without a trial of its own, and its global routing ended with no edge
short of tracks.

In the previous release's second layouts, KP1 missed hold by 2.14 ps at the
slow corner on one endpoint of the buffer's elastic write FIFO, and KP4 by
45.08 ps (slow) and 26.75 ps (fast) on 57 endpoints of the scheduler
formatter's held metadata register, behind a clock gate 129 ps later than its
launch. Both misses appeared in detailed routing, after the flow's last timing
repair, which the route repair now follows.

Post-route repair trial
-----------------------

The flow ends its timing repairs after global routing, so nothing repairs
what detailed routing changes, and both second layouts missed hold only after
it. Two ways were open: a hold margin for the flow's own repairs, which act
on global-route parasitics, or a repair after detailed routing on the
extracted wires, followed by routing the changed nets again. A margin has to
be guessed ahead of the routing it is meant to cover, applies to every path,
and takes the clock tree and global routing stages again to try (over 20
minutes for KP4), so the trial took the second way, and the margin was not
tried.

Both second layouts were first run again outside the repository, from the
same netlists and settings (the RTL before this release), and their final
reports gave the same figures to the hundredth of a picosecond. Trials then
loaded copies of those routed designs (``5_2_route.odb``, before fill) in the
flow's own set-up, and ran in turn the commands of
``syn/pnr_route_repair.tcl``: extraction with the platform's rules, hold
repair on the extracted parasitics, incremental global routing of the
changed nets, detailed placement, and detailed routing with the flow's own
arguments. Both then extracted the result again with the same rules and
timed it at both corners. The KP4 trial used a hold margin of 5 ps and the
KP1 trial the file as committed, with 15 ps. Each ran with two threads.

=============================  ====================  ====================
Figure                         KP1                   KP4
=============================  ====================  ====================
Hold WNS before, slow / fast   -2.20 / 12.12 ps      -45.21 / -26.83 ps
Hold buffers inserted          3,060                 2,014
Cells resized                  646                   452
Router DRC after the routing   0                     0
Setup WNS, slow / fast corner  683.07 / 1,629.24 ps  290.39 / 1,486.77 ps
Hold WNS, slow / fast corner   49.18 / 24.18 ps      11.76 / 4.96 ps
Wall time of the repair and    2 min 47 s            4 min 14 s
routing
=============================  ====================  ====================

Both met setup and hold at both corners with no DRC violation and every net
routed, without fill and the final report. The KP4 margin of 5 ps left 4.96 ps
at the fast corner, so the committed file takes 15 ps. An earlier trial on the
same copies with the router's own post-route repair command (``tools/README.rst``,
Layout) also met both corners (KP1 hold 41.16 ps slow, KP4 18.87 ps slow and
5.39 ps fast, KP4 setup 153.18 ps), but that command is the router's own, and
the hook keeps to OpenROAD's commands. ``syn/config.mk`` runs the file after
detailed routing (``POST_DETAIL_ROUTE_TCL``), and the layouts under Results
were run with it.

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

Post-route setup trial
----------------------

The first KP4 layout of the RTL with PFC reception missed setup after
detailed routing, on one endpoint, by 14.77 ps. A trial outside the repository
took a copy of that layout's work folder up to global routing
(``5_1_grt.odb``) and ran the flow again from detailed routing, with
``syn/pnr_route_repair.tcl`` changed in the copy to repair setup on the
extracted parasitics before the hold repair. The rest of the flow and its
settings were those of the first layout.

=============================  =====================  =====================
Figure                         First layout           Trial
=============================  =====================  =====================
Setup WNS, slow / fast corner  -14.77 / 1,233.72 ps   1.91 / 1,186.90 ps
Hold WNS, slow / fast corner   50.29 / 24.43 ps       50.29 / 24.43 ps
Router DRC, unrouted nets      0, 0                   0, 0
Cells resized for setup        none                   45
Hold buffers of the repair     2,997                  2,997
=============================  =====================  =====================

The setup repair started at -13.83 ps on the extracted wires and ended at
-1.12 ps by its own figure, and the final report after routing gave 1.91 ps.
It inserted no buffer. The trial took about 9 minutes with four threads. The
committed hook does the same, and the second KP4 layout under Results, run
whole from the netlist, reproduced the trial's figures to the hundredth of a
picosecond. A register stage in front of the bank macros' address pins was
not tried then, because it changes the write timing of the buffer. It was
added later (Bank access stage).

Bank access stage
-----------------

The path that the setup repair on the routed wires closed by 1.91 ps ran from
the awake flag of one bank's RAM wrapper through the write bank choice and the
row multiplexer to the address pins of another bank's macros. No synthesis
figure named it (1,448.67 ps with fan-out wires): the wires that carry each
bank's row to the pins of its 15 macros are not in synthesis, and after global
routing they took about 2 ns of the path. ``kp_buf`` now registers the choice
in a bank access stage (Timing structure), so the choice ends at registers and
the free lists, and each bank's pins are driven from a register. The stage
adds about 790 register bits (88 row bits, the 576-bit code word, the 109-bit
read sideband and 20 flags) behind 10 clock gates in each build.

Both trials ran outside the repository with the flow, ``syn/config.mk`` and
its hooks as committed, from the netlist of ``make synth-kp4``, up to global
routing (the flow's ``grt`` target) with ``NUM_CORES`` at 4: before on the RTL
of commit d5247f5, after on the RTL with the stage. The trial before gave the
first layout's figures again: 7,905 and 26,893 hold buffers and the repair
after global routing ending 234.09 ps short on the same endpoint. A fresh
session then loaded each ``5_1_grt.odb`` and timed the paths on its
global-route parasitics, which reads 19 to 25 ps below the flow's own report.
In synthesis the path starts at the sleep state, one gate before the awake
flag.

==============================================  ===========  ===========  ==========================
Figure, slow corner                             Before (ps)  After (ps)   Measured by
==============================================  ===========  ===========  ==========================
KP4 layout estimate of synthesis, worst path    39           98           ``make synth-kp4``
of the build, the only path it gives
KP4 fan-out wires: awake flag to the address    1,448.67     1,479.96     ``make synth-kp4``
pins; after, to the access stage
KP4 fan-out wires: access stage to the address  --           2,742.47     ``make synth-kp4``
pins
KP4 fan-out wires, worst path of the build      166.68       38.58        ``make synth-kp4``
KP1 layout estimate, worst path of the build    186          174          ``make synth-kp1``
KP1 fan-out wires: awake flag to the address    1,285.78     1,344.09     ``make synth-kp1``
pins; after, to the access stage
KP1 fan-out wires: access stage to the address  --           2,742.47     ``make synth-kp1``
pins
KP1 fan-out wires, worst path of the build      158.14       221.73       ``make synth-kp1``
KP4 global routing, repair of the flow: first   -468.38,     -718.57,     global routing trial
row and last row                                -234.09      393.49
KP4 global routing, the flow's report: worst    -277.41      397.00       global routing trial
path of the build
KP4 global routing, fresh session: awake flag   -296.75      1,161.58     global routing trial
to the address pins; after, to the access
stage
KP4 global routing, fresh session: access       --           400.51       global routing trial
stage to the address pins
KP4 global routing, fresh session: awake flag   848.96       717.81       global routing trial
to the link write buffers
==============================================  ===========  ===========  ==========================

Before, the worst path of the build after global routing was this one. After,
no endpoint missed once the repair had run, and the worst path (397.00 ps)
runs from a bank's awake flag through the choice into ``kp_link`` and on to a
PFC request register. The first row of the repair after the stage, -718.57 ps,
is the address pins of one bank from their registers before the repair
buffered their nets. The clock tree stage inserted 4,067 hold buffers and the
repair after global routing 19,461, against 7,905 and 26,893 before. The
trials took 24 min 49 s before, beside the buffer tests on the other cores,
and 9 min 53 s after. Neither went on to detailed routing, so the final slack
of a whole layout of the stage is not measured. Of the synthesis figures, the
worst KP4 path with fan-out wires moved from the held count's late strobes
(166.68 ps) to the same path at 38.58 ps, and the choice into the link write
buffers from 237.86 ps to 73.65 ps, within the spread between runs given
under Results.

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
``kp_admit``      334 of 334    100.0 %  112 of 112    100.0 %
``kp_buf``        153 of 153    100.0 %  58 of 58      100.0 %
``kp_csr_pm``     467 of 467    100.0 %  230 of 230    100.0 %
``kp_ecn``        93 of 93      100.0 %  24 of 24      100.0 %
``kp_icrc``       346 of 346    100.0 %  127 of 127    100.0 %
``kp_ingress``    196 of 196    100.0 %  78 of 78      100.0 %
``kp_link``       463 of 463    100.0 %  200 of 200    100.0 %
``kp_parser``     123 of 123    100.0 %  78 of 78      100.0 %
``kp_pfc``        89 of 89      100.0 %  28 of 28      100.0 %
``kp_pfc_rx``     50 of 50      100.0 %  14 of 14      100.0 %
``kp_qpctx``      191 of 191    100.0 %  77 of 77      100.0 %
``kp_sched``      259 of 259    100.0 %  76 of 76      100.0 %
``lib``           104 of 104    100.0 %  48 of 48      100.0 %
whole             2882 of 2882  100.0 %  1154 of 1154  100.0 %
================  ============  =======  ============  =======

All 227 cover points reached their minimum, in the clean-clone run of
commit 586d06a, the cell queue overflow bin among them, with the carve's (the carve check's hit and miss, carved and
ordinary decisions back to back in both orders and two carved decisions in
back-to-back cycles, carved releases by kind) among them. The carved surplus
has no top-level bin: a carved packet is a RoCEv2 frame charged from its IP
length, which equals its stored cells once it passes the length check, so no
port traffic makes one, and the link unit tests release carved surpluses.
``build/coverage/holes.txt`` still lists 202 lines with a point that one
instance or parameter set did not reach, which the merged figures count as
reached.

Not run
=======

No timing simulation of either layout was run, and the routed netlists were
simulated without their delays. The netlists of the admission pipeline built
alone were not checked. The placement density of the KP4 layout was not tried
on its own before the whole layout. The clock-gate tables were written by the
script of ``make cg-tables`` from the netlists of ``make synth-kp1`` and ``make
synth-kp4``, not by the target itself, which synthesizes both builds again
first. The admission pipeline built alone was not synthesized on the RTL with
telemetry, and no whole ``make test`` was run at a second seed on that RTL.
