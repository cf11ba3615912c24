=====================================
Karpathos-TM interface specification
=====================================

Karpathos-TM is the receive half of a RoCEv2 storage NIC. Frames arrive from one
100 GbE MAC (KP1) or four 25 GbE MACs (KP4). They are checked, classified and cut
into 64-byte cells, stored in a shared buffer of 16,384 cells (1 MiB), and
delivered to the host DMA engine in strict priority and deficit round robin
order. Admission control keeps lossless classes lossless with PFC and headroom,
ECN marking and CNP requests signal congestion per queue pair, and clock gating
and bank sleep save power at partial load.

This document specifies what is seen at the ports and registers. It is complete
enough to build a reference model from, and where RTL and model disagree, this
document decides which is fixed.

Builds
======

Both builds come from one source tree. ``kp_top`` has two parameters.

============  ===========  =======  ==================================
Build         NUM_PORTS    MAC_W    MAC line rate per port
============  ===========  =======  ==================================
KP1           1            512      100 Gb/s
KP4           4            128      25 Gb/s
============  ===========  =======  ==================================

All ports, including the MAC and host streams, are synchronous to one clock
``clk`` of 333 MHz. A queue is one port and priority pair. Its number is
``qid = port * 8 + priority``, so KP1 has 8 queues and KP4 has 32.

Clock and reset
===============

``rst_n`` is an active-low asynchronous reset. It is synchronised inside the
block, so internal state leaves reset two clock edges after ``rst_n`` rises.
There is one reset domain. A reset clears every register to the reset value
given in this document, empties every queue, returns every buffer cell to the
free lists and clears every statistic. Packets in flight are lost and are not
counted. A packet in flight on an output ends without ``tlast``, so the
receivers of the host, CNP and PFC transmit streams and the register master
must be reset with the block, as AXI4-Stream and AXI4-Lite require. That
includes the reset that ``PARITY_FATAL`` calls for.

A cycle is the clock period that ends at a rising edge of ``clk``, and the
cycle in which ``rst_n`` rises is cycle 0. A transfer is accepted in the cycle
at whose end its valid and ready are both high. An output is in cycle c as it
stands before the edge that ends cycle c.

After reset the QP context memory is cleared, one entry per cycle, which takes
4,096 cycles. ``STATUS.QP_INIT_DONE`` rises when it is finished. Until then
``mac_rx_tready`` is low on every port. QP commands issued before
``QP_INIT_DONE`` wait until the clear is finished.

A reset leaves the Q-Channel stopped (see Power management). With ``qreqn``
high through the reset, ``qacceptn`` rises at the fifth rising edge of ``clk``
after ``rst_n`` rises, and the register port and the credit return accept
transfers from cycle 5.

In the first cycles after reset the outputs are as follows, with ``qreqn``
high through the reset.

=====================  ==========================================================
Output                 Value after reset
=====================  ==========================================================
``mac_rx_tready``      0 until ``QP_INIT_DONE``, then 1
``pfc_req``            0
``pfc_tvalid``         0
``tx_pause``           0
``host_tvalid``        0
``cr_tready``          0 in cycles 0 to 4, 1 from cycle 5
``cnp_tvalid``         0
``s_axil_*ready``      0 in cycles 0 to 4, 1 from cycle 5
``s_axil_bvalid``,     0
``s_axil_rvalid``
``qacceptn``           0 (stopped) in reset and in cycles 0 to 4, 1 from cycle 5
``qdeny``              0
``qactive``            follows its inputs (see Power management)
``irq``                0
=====================  ==========================================================

A reset clears ``CARVE`` in the shadow and the active set, every
``carve_used``, ``carve_port_used`` and ``shared_total``, and the
``CARVE_ADMIT`` and ``CARVE_MISS`` counters. In the first cycle in which the
register port accepts an access, ``CARVE``, ``CARVE_USED`` and ``SHARED_USED``
read 0.

Every port is disabled after reset (``CTRL.PORT_EN`` is 0). A disabled port
accepts and discards whole frames. A port leaves reset out of sync with its MAC,
and discards what it accepts until it has seen a frame boundary, as given under
Frame boundaries.

Ports
=====

MAC receive, one per port
-------------------------

=================  =====  =====================  ==========================================
Signal             Dir    Width                  Description
=================  =====  =====================  ==========================================
mac_rx_tdata       in     NUM_PORTS x MAC_W      frame bytes, byte 0 in bits 7:0
mac_rx_tkeep       in     NUM_PORTS x MAC_W/8    contiguous low bytes, partial only on tlast
mac_rx_tvalid      in     NUM_PORTS              beat valid
mac_rx_tready      out    NUM_PORTS              beat accepted when high with tvalid
mac_rx_tlast       in     NUM_PORTS              last beat of a frame
mac_rx_tuser       in     NUM_PORTS              FCS error, sampled on the last beat
=================  =====  =====================  ==========================================

Port p uses bits ``[p*MAC_W +: MAC_W]`` of ``mac_rx_tdata`` and the matching
slice of the other buses. A frame includes its 4-byte FCS. The block never
checks the FCS itself and trusts ``tuser``. ``mac_rx_tready`` is low only during
reset, during the QP memory clear and while the Q-Channel is stopped. The MAC
cannot be stopped otherwise. Every accepted beat belongs to a frame that is
either delivered or counted, as given under Receive path.

Inside a frame the MAC must never hold ``tvalid`` low for 16 or more
consecutive cycles. The block uses this bound to find frame boundaries after
reset.

PFC transmit, one per port
--------------------------

=================  =====  =====================  ==========================================
Signal             Dir    Width                  Description
=================  =====  =====================  ==========================================
pfc_req            out    NUM_PORTS              level request to send one PFC frame
pfc_gnt            in     NUM_PORTS              one-cycle grant from the MAC
pfc_tdata          out    NUM_PORTS x MAC_W      frame bytes, byte 0 in bits 7:0
pfc_tkeep          out    NUM_PORTS x MAC_W/8    contiguous low bytes
pfc_tvalid         out    NUM_PORTS              beat valid
pfc_tready         in     NUM_PORTS              beat accepted
pfc_tlast          out    NUM_PORTS              last beat of the frame
=================  =====  =====================  ==========================================

``pfc_req`` stays high until the MAC answers with ``pfc_gnt``. A grant while
``pfc_req`` is low is ignored. The frame content is taken from the pause state
in the grant cycle, so a change that happens while a request waits is carried
by that same frame. The frame is streamed from the cycle after the grant. In
KP1 it is one beat with 60 bytes kept. In KP4 it is four beats, the last with
12 bytes kept. ``pfc_req`` falls in the cycle after the grant and can rise
again in the cycle after ``pfc_tlast`` is accepted. The MAC appends the FCS.

Transmit pause
--------------

=================  =====  =====================  ==========================================
Signal             Dir    Width                  Description
=================  =====  =====================  ==========================================
tx_pause           out    NUM_PORTS x 8          priority paused by the link partner
=================  =====  =====================  ==========================================

Port p uses bits ``[p*8 +: 8]``, bit i for priority i. The output is a
registered level for the NIC transmit scheduler, which must not start a frame
of a priority whose bit is high. It is set from the PFC frames that the port
receives, as given under PFC reception.

Host packets
------------

=================  =====  =====  ================================================
Signal             Dir    Width  Description
=================  =====  =====  ================================================
host_tdata         out    512    frame bytes without FCS, byte 0 in bits 7:0
host_tkeep         out    64     contiguous low bytes, partial only on tlast
host_tvalid        out    1      beat valid
host_tready        in     1      beat accepted
host_tlast         out    1      last beat of a packet
host_tuser         out    96     metadata on the first beat, ECC flag on the last
=================  =====  =====  ================================================

The host stream follows AXI4-Stream rules: while ``host_tvalid`` is high and
``host_tready`` is low, every output holds. Any ``host_tready`` pattern is legal
and never loses or reorders data. Bits of ``host_tuser`` that carry no field in
a beat are zero.

=============  =====  ==================================================================
Bits           Beat   Field
=============  =====  ==================================================================
1:0            first  ingress port
4:2            first  scheduling priority (the queue the packet was served from)
18:5           first  frame length in bytes without FCS
19             first  RoCEv2 packet
43:20          first  destination QPN (0 for other packets)
47:44          first  QP generation read at admission
55:48          first  BTH opcode
79:56          first  PSN
80             first  arrived with CE
81             first  marked CE by this block
89:82          first  charged cells, the cell count that the credit return must give back
                      (0 for a carved packet, see READ response carve)
92:90          first  received priority (used for buffer accounting and PFC)
93             first  the packet carries a telemetry trailer (see Queue-depth telemetry)
94             any    zero
95             last   uncorrectable ECC error in a cell of this packet
=============  =====  ==================================================================

In a one-beat packet both the first-beat fields and bit 95 are present. For a
packet that is not RoCEv2 the QPN, generation, opcode and PSN fields are zero,
and the charged cells field gives its charge, for which no credit is returned.
A packet without a trailer is F bytes long, where F is the frame length field
of bits 18:5. A packet with a trailer is F + 4 bytes long.

Credit return
-------------

=================  =====  =====  ============================================
Signal             Dir    Width  Description
=================  =====  =====  ============================================
cr_tdata           in     48     one return
cr_tvalid          in     1      return valid
cr_tready          out    1      return accepted
=================  =====  =====  ============================================

``cr_tdata`` carries the QPN in bits 23:0, the QP generation from the packet
metadata in bits 27:24 and a cell count in bits 47:32. Bits 31:28 are ignored.
One return can give back the cells of several packets of one QP and generation.
The host must return, in total, exactly the charged cells given in the metadata
of every RoCEv2 packet it receives. A return accepted before
``STATUS.QP_INIT_DONE`` is applied when the clear ends, to a cleared entry, so it
is counted in ``CR_UNKNOWN_QP``. ``cr_tready`` is low while the Q-Channel is
stopped and may be low at other times.

CNP request
-----------

=================  =====  =====  ============================================
Signal             Dir    Width  Description
=================  =====  =====  ============================================
cnp_tdata          out    32     QPN in bits 23:0, ingress port in bits 25:24,
                                 bits 31:26 zero
cnp_tvalid         out    1      request valid
cnp_tready         in     1      request accepted
=================  =====  =====  ============================================

Registers
---------

The register port is an AXI4-Lite slave with a 16-bit byte address and 32-bit
data (``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``,
``s_axil_r*``). Accesses are word aligned, the two low address bits are
ignored, ``wstrb`` selects the bytes written, and ``awprot`` and ``arprot`` are
ignored. One read and one write can be in progress at a time.

Power and interrupt
-------------------

========  =====  ===================================================================
Signal    Dir    Description
========  =====  ===================================================================
qreqn     in     Q-Channel quiescence request, active low
qacceptn  out    Q-Channel accept, active low
qdeny     out    Q-Channel deny
qactive   out    activity hint to the clock controller
irq       out    level interrupt, high while an enabled cause is pending
========  =====  ===================================================================

Test
----

========  =====  ===================================================================
Signal    Dir    Description
========  =====  ===================================================================
scan_en   in     scan shift enable, active high, synchronous to ``clk``
========  =====  ===================================================================

``scan_en`` high holds every clock gate of the block open, so that every
register is clocked in every cycle, as a scan shift needs. A register behind a
clock gate has no enable of its own, so while ``scan_en`` is high it loads its
input in every cycle, not only in the cycles its gate would open: the
configuration registers, the cell and event queues, the held read data of the
memories and the pipeline registers do not keep their contents, and traffic,
statistics and register reads are not defined. ``scan_en`` is for a scan test
only. After it has been high, the block is reset with ``rst_n`` before it is
used again. In function mode ``scan_en`` is tied low, and the block then
behaves as this document describes. The clock gates sample it while ``clk`` is
low, so a change takes effect at the next rising edge of ``clk``. It is low
through reset and in the first cycle after it.

Receive path
============

Each port cuts its frames into 64-byte cells and writes every cell into a cell
queue of its own. One merge takes one cell per cycle from the queues, in round
robin over the ports whose queue holds a cell, and passes it to the parser and
the buffer. A cell of a KP1 port is one beat. A cell of a KP4 port is four
beats, and the last cell of a frame holds what is left.

======  ==================  ==============================
Build   Cell queue depth    Merge rate
======  ==================  ==============================
KP1     4 cells             one cell per cycle, all ports
KP4     128 cells per port  one cell per cycle, all ports
======  ==================  ==============================

The merge reads the cell at the head of each queue one cycle ahead into a
register of the port, which is not counted in the depth. A port that the merge
does not serve therefore holds one cell more than the depth (5 cells in KP1,
129 in KP4).

Frame boundaries
----------------

A port is in sync when it knows whether its MAC is between frames. It leaves
reset out of sync. It comes into sync when it accepts a beat with ``tlast``, or
when ``tvalid`` has been low for 16 consecutive cycles. Cycles in which
``tready`` is low count as idle when ``tvalid`` is low, so a MAC that is idle
through the QP memory clear is in sync when ``tready`` rises. A MAC that offers
a beat before 16 idle cycles have passed, and holds it through the clear, has
that beat and the rest of its frame up to ``tlast`` discarded.

While a port is out of sync it takes every accepted beat as the tail of a frame
that started before reset, and discards it, including the beat with ``tlast``.
The discarded beats are counted as one frame in ``DISCARD_SYNC`` when the port
comes into sync, provided the port was enabled in a cycle in which one of them
was accepted.

A port stays in sync when it is disabled and enabled, because it follows frame
boundaries while disabled. A data frame whose first beat is accepted while the
port is disabled is discarded up to its last beat. It is counted in
``DISCARD_SYNC`` when the port is enabled in a cycle in which a later beat of
the frame is accepted, and otherwise it is not counted.

Frame checks at the MAC
-----------------------

MAC control frames follow their own rules, given under PFC reception, and
the rest of this section is about the other frames, the data frames. Every data
frame whose first beat is accepted while its port is enabled and in sync is
counted in ``RX_FRAMES``. The following frames are dropped and counted per
port.

===============  ===========================================================  ==================
Case             Rule                                                         Counter
===============  ===========================================================  ==================
out of sync      frame started before reset or before the port was enabled    ``DISCARD_SYNC``
runt             fewer than 64 bytes including FCS                            ``DROP_RUNT``
overflow         a cell of the frame found no room in its port's cell queue   ``DROP_OVERFLOW``
oversize         more bytes than ``MAX_FRAME`` including FCS                  ``DROP_OVERSIZE``
FCS error        ``tuser`` high on the last beat                              ``DROP_FCS``
===============  ===========================================================  ==================

A runt never enters the buffer. An oversize frame is cut at ``MAX_FRAME``
bytes, and the rest is discarded up to its last beat. A port disabled in the
middle of a frame ends that frame, which is then dropped with no counter. Such a
frame leaves no cell when fewer than two of its cells had been queued, and
otherwise ends with an abort cell. Each of these frames is counted once, in the
first matching row.

Cell queue overflow
-------------------

A frame is taken only when its first cell finds at least two free entries in
its port's cell queue, or one when the frame ends in that cell. Its first two
cells, which hold every header field the parser reads, are then always
delivered whole. A frame whose first cell finds less room is dropped whole. None
of its cells leaves the port, and the rest of its beats are discarded up to its
last beat.

A later cell that finds the queue full ends its frame. That cell and the rest of
the frame's beats are discarded, and an abort cell is queued behind the cells
already queued as soon as an entry is free. The frame then fails with reason
abort under Packet checks and is rolled back, with all of its charges
released. Admission has already decided such a frame on its complete headers,
so it is counted in ``ADMIT`` or in the drop counter of its admission check as
well.

Both kinds are counted once in ``DROP_OVERFLOW`` of their port, in the cycle in
which the cell that found no room arrives. A frame whose first cell arrives
while an abort cell of its port still waits for an entry is dropped whole. Every
other frame is taken by the same rule as if no frame had been dropped, so an
overflow never changes another frame.

Burst tolerance
---------------

The merge serves every port with a cell at least once in every four cycles. A
port that presents a beat every cycle brings ``c / b`` cells a cycle for frames
of b beats and c cells, so its queue grows only while that exceeds the share
the other ports leave it. The table gives how long ports may present a beat in
every cycle, from an empty queue, before the first frame is dropped. The
derived figure follows from the queue depth and the merge rate, rounded down.
The measured figure is the first drop seen by the unit tests ``ingress_kp1_burst`` and
``ingress_kp4_burst``, in which the ports at 25 Gb/s carry 65-byte frames.

=====  ====================================  =====================  ==============================  =============================
Build  Load                                  Frames of the burst    Derived                         Measured
=====  ====================================  =====================  ==============================  =============================
KP1    the port                              any                    no limit                        no drop in 8,000 cycles
KP4    one port, the other three at 25 Gb/s  any                    1,900 cycles (30,400 bytes)     first drop after 2,015 cycles
KP4    one port, the other three at 25 Gb/s  9,216 bytes            no limit                        no drop in four frames
KP4    all four ports                        any                    800 cycles (12,800 bytes each)  first drop after 850 cycles
KP4    all four ports                        multiples of 64 bytes  no limit                        no drop in eight frames each
=====  ====================================  =====================  ==============================  =============================

The worst frames are those of 65 bytes, which take five beats and two cells.

The abort after a frame's first two cells is not reached at the rates of the
ports. The merge has no ready from the buffer or the host, so host stalls never
slow it, and it serves a KP1 port in every cycle and a KP4 port at least once in
every four cycles (64 bytes, or 42.6 Gb/s at 333 MHz), while a frame's later
cells arrive at most once a cycle on the 512-bit KP1 bus and once in four cycles
on the 128-bit KP4 bus. A frame whose first cell found two free entries never
finds its queue full, and only the unit tests ``ingress_kp1_abort`` and
``ingress_kp4_abort``, which hold the merge from the testbench, reach the abort.

Classification
--------------

The parser reads the first two cells (128 bytes) of a frame.

* Up to two VLAN tags (TPID 0x8100 or 0x88A8) are skipped. The L3 offset is 14,
  18 or 22 bytes. A frame with three or more tags is not IP.
* EtherType 0x0800 is IPv4 when the IHL is 5 or more, with options allowed.
  EtherType 0x86DD is IPv6. Any other EtherType is not IP.
* A frame is RoCEv2 when it is IPv4 that is not a fragment (MF clear and
  fragment offset 0) with protocol 17, or IPv6 with next header 17, and the UDP
  destination port is 4791. IPv6 extension headers are not followed, so such a
  frame is not RoCEv2.
* From a RoCEv2 frame the BTH opcode (BTH byte 0), the destination QP (BTH bytes
  5 to 7) and the PSN (BTH bytes 9 to 11) are taken.
* The IP total length L is the IPv4 total length, or 40 plus the IPv6 payload
  length. The ECN field is the low two bits of the IPv4 TOS or of the IPv6
  traffic class.
* A frame whose headers run past its last byte is classified from bytes that
  this document does not define. It is delivered, changed at most by a CE mark,
  or dropped, and is counted by the rule that then applies.

The received priority of a RoCEv2 frame comes from the port's tables. With
``CFG.TRUST_DSCP`` clear it is ``PCP_MAP[pcp]``, where pcp is the PCP of the
outer tag, or 0 for an untagged frame. With ``CFG.TRUST_DSCP`` set it is
``DSCP_MAP[dscp]``. Every frame that is not RoCEv2 takes ``CFG.DEFAULT_PRIO``.

Each frame is charged a number of cells at admission.

* IP frames: ``ceil((max(l3off + L, 60 + 4 * ntags) + 4) / 64)``, where ntags
  is the number of tags.
* Other frames: ``ceil(MAX_FRAME / 64)``.

Packet checks
-------------

Every frame in the buffer receives one verdict when its last cell has arrived.
The first failing check in this order decides the reason. The oversize and FCS
rows are counted at the MAC, as given in the table above. The IP checks count
only the frames whose reason they are. A frame that admission has already
dropped is still checked and counted here, and a frame that fails a check here
has already been counted in ``ADMIT`` if it was admitted, because admission
comes first.

=============  ==================================================================  ================
Check          Rule                                                                Counter
=============  ==================================================================  ================
abort          the port was disabled during the frame, or its cell queue           none
               overflowed (counted at the MAC in ``DROP_OVERFLOW``)
oversize       the frame was cut at ``MAX_FRAME``, whatever its FCS flag           ``DROP_OVERSIZE``
FCS            ``tuser`` was high on the last beat                                  ``DROP_FCS``
length         IP frames: F must equal l3off + L, where F is the frame length      ``DROP_LENGTH``
               without FCS, except that any F up to 60 + 4 x ntags is accepted
               when F is larger than l3off + L (padding)
IPv4 checksum  the IPv4 header checksum over IHL x 4 bytes must verify             ``DROP_IPCSUM``
ICRC           RoCEv2 frames: the invariant CRC must match                          ``DROP_ICRC``
=============  ==================================================================  ================

Padding is allowed up to 60 bytes plus 4 bytes for each tag, because a switch
that inserts a tag into a padded frame keeps the padding.

The ICRC is the CRC-32 of Ethernet (reflected, polynomial 0x04C11DB7, initial
value 0xFFFFFFFF, final inversion, as computed by ``zlib.crc32``) over eight
bytes of 0xFF followed by the bytes from the L3 offset to l3off + L - 4. In that
range these fields are replaced by ones: the IPv4 TOS, TTL and header checksum,
or the IPv6 traffic class, flow label and hop limit; the UDP checksum; and BTH
byte 4. The four bytes at l3off + L - 4 hold the ICRC, least significant byte
first. A frame that fails a check is rolled back from the buffer and all of its
charges are released.

Admission
=========

Each frame is admitted or dropped when its headers are known, which is by its
second cell. Admission decisions are made one at a time in arrival order of the
header events. The charge n is the cell count given under Classification. The
packet is accounted in queue (port, received priority), which is called its
accounting queue. A QP priority override changes only the queue the packet is
scheduled from, never its accounting, headroom or PFC.

Pools
-----

Each accounting queue has a reserved floor (``FLOOR``). Above the floor it may
use the shared pool (``SHARED_POOL`` cells for the whole block). A lossless
queue (its bit set in ``CFG.LOSSLESS``) may also use its port's headroom pool
(``HEADROOM`` cells per port). The block keeps these counters.

====================  ==========================================================
Counter               Meaning
====================  ==========================================================
floor_used[q]         cells of queue q charged to its floor
shared_used[q]        cells of queue q charged to the shared pool
hdrm_used[q]          cells of queue q charged to its port's headroom
hdrm_port_used[p]     sum of hdrm_used over the queues of port p
carve_used[q]         cells of queue q charged to its port's carve
carve_port_used[p]    sum of carve_used over the queues of port p
shared_total          sum of shared_used over all queues
charged_total         all charged cells
occupancy[q]          floor_used + shared_used + hdrm_used + carve_used of queue q
pfc_occupancy[q]      floor_used + shared_used + hdrm_used of queue q
====================  ==========================================================

ECN marking, the telemetry trailer and every rule that names the occupancy use
``occupancy[q]``. PFC generation and the storm watchdog use
``pfc_occupancy[q]``, so cells charged to a carve never pause the partner. With
every ``CARVE`` at 0 the two are equal.

Checks
------

The checks run in this order, and the first that fails decides.

#. A RoCEv2 frame whose QP entry is invalid, or whose tag differs from QPN bits
   23 to 12, is dropped as an unknown QP (``DROP_UNKNOWN_QP``).
#. A queue in drop mode (see PFC) drops the frame (reason ``DROPMODE``).
#. The global cap drops the frame (reason ``CAP``) when
   ``charged_total + held + n > 16384 - 256``. Here held counts buffer cells
   written for frames not yet decided, cells of dropped frames not yet
   returned to the free lists, and cells of failed frames as given under
   Release. The margin of 256 cells covers cells that can be written before
   their decision. The cells that an admitted frame writes beyond its charge (a
   frame longer than its IP length, until it fails its length check) are
   neither charged nor held before its verdict, and are held from the verdict
   on, as given under Release.
#. The carve check applies to a READ response (see READ response carve). When
   ``carve_port_used[p] + n <= CARVE[p]``, the frame is admitted to the carve
   and no later check applies. Otherwise the frame goes on to the next check
   and, while ``CARVE[p]`` is not zero, is counted in ``CARVE_MISS``.
#. The QP credit limit applies to a RoCEv2 frame of a known QP whose limit is
   not zero. When ``qp_occupancy + n > limit``, a lossy frame is dropped
   (reason ``QPLIMIT``). A lossless frame goes on to the pool check, and if that
   admits it, it is marked CE if it is ECT and counted in ``QP_LIMIT_MARK``
   whether ECT or not.
#. The pool check. Let ``f = min(n, FLOOR - floor_used)`` (0 when the floor is
   full) and ``r = n - f``. Let ``free = max(SHARED_POOL - shared_total, 0)``
   and ``thr = free << ALPHA`` for ALPHA of 0 or more, or ``free >> -ALPHA``
   for a negative ALPHA, limited to 32,767. The shared check passes when r is 0,
   or when ``r <= free`` and ``shared_used < thr``.

   * A lossy queue charges f to its floor and r to the shared pool when the
     shared check passes, and otherwise drops (reason ``POOL``).
   * A lossless queue that passes the shared check and is not in XOFF charges
     the same way. Otherwise, when ``hdrm_port_used + r <= HEADROOM``, it
     charges f to its floor and r to the headroom. Otherwise it drops (reason
     ``POOL``) and raises the ``LOSSLESS_DROP`` interrupt cause. A cap drop of
     a lossless frame raises the same cause.

An admitted frame adds n to ``charged_total`` and, when it is RoCEv2 of a known
QP and not carved, to the QP occupancy (see QP context). It is counted in
``ADMIT``. Every drop in checks 2, 3, 5 and 6 is counted in the drop counter of
its accounting queue and reason.

Release
-------

A release of k cells from a queue takes them from its headroom first, then from
its shared pool, then from its floor: ``h = min(k, hdrm_used)``, then
``s = min(k - h, shared_used)``, and the rest from the floor. A release of k
cells is therefore the same as k releases of one cell.

* A cell read out of the buffer toward the host is released in the cycle of its
  read, one cell at a time.
* A frame that fails a check after it was admitted has its whole charge
  released in one operation, which leaves ``charged_total`` and the queue's
  counters in the third cycle after its verdict. Its written cells count as held
  from the first cycle after its verdict until they are returned to the free
  lists, one per cycle. A cap check in the first or second cycle after the
  verdict therefore counts those cells twice, once as held and once in
  ``charged_total``.
* An admitted frame that holds fewer cells than it was charged (a frame that is
  not IP is charged ``ceil(MAX_FRAME / 64)``) has the surplus released in one
  operation when it is appended to its scheduling queue.

Every release carries the carved bit of its packet. A release of a carved
packet takes its k cells from ``carve_used`` of the queue and from
``carve_port_used`` of the port, and from no other pool. A release of any other
packet follows the order above and never touches the carve.

In one cycle the releases of a queue are applied before a charge to it, and all
charges and releases that reach a counter in that cycle are summed, so none is
lost.

READ response carve
-------------------

Each port can set aside ``CARVE`` cells for the READ responses that the NIC's
own requester asked for. A frame is a READ response when it is RoCEv2 and its
BTH opcode is 0x0D, 0x0E, 0x0F or 0x10 (RC RDMA READ response First, Middle,
Last and Only). No other frame, and no response of another transport, is ever
carved. With ``CARVE`` at 0 on a port, its frames are admitted exactly as
without the carve, and nothing is counted in ``CARVE_MISS``.

A READ response that passes checks 1 to 3 and fits the carve (check 4) is a
carved packet. It is charged n to ``carve_used`` of its accounting queue, to
``carve_port_used`` of its port and to ``charged_total``, and to no other pool.
It skips the QP credit limit and the pool check, so it is never dropped for
``QPLIMIT`` or ``POOL`` and never marked because of its QP limit. It is not
charged to the QP occupancy, its host metadata gives a charged cell count of 0,
and the host returns no credit for it. It is still judged by ECN marking on the
occupancy of its queue and on the QP occupancy, may raise a CNP request, is
counted in ``ADMIT`` and ``CARVE_ADMIT``, is scheduled by its QP's priority
override like any packet, and is stamped by the telemetry trailer. A carved
enqueue never makes its queue enter XOFF, and the release of a carved packet
never makes it leave XOFF.

A carved packet that fails its checks after admission has its whole charge
released from the carve, and sends no QP uncharge (its QP occupancy was never
charged, and nothing is counted in ``UNCH_GEN_MISMATCH`` for it). Its surplus,
if any, is released from the carve too.

A READ response that misses the carve is handled as any other frame from check
5 on and charged as today, including to the QP occupancy. Drop mode, an unknown
QP and the global cap drop READ responses like any frame, before the carve
check, and are not counted as carve misses. Storm drop mode is therefore an
exception to the carve's promise.

The requester budgets with the charge rule of Classification. A READ response
carries at most PMTU bytes of payload behind the IP, UDP, BTH and AETH headers
and the ICRC, so with up to two VLAN tags, over IPv4 or IPv6, its charge is at
most PMTU / 64 + 2 cells.

=====  ===============================
PMTU   Largest charge of one response
=====  ===============================
256    6 cells
512    10 cells
1024   18 cells
2048   34 cells
4096   66 cells
=====  ===============================

A READ of B bytes then takes at most ``ceil(B / PMTU) * (PMTU / 64 + 2)`` cells
of the carve. A requester that issues a READ only when that amount, added to the
amount of its outstanding READs, fits ``CARVE`` never has a response dropped
while the sizing rule below holds, the host drains and no queue of the port is
in drop mode. A response is outstanding from the issue of its READ until the
host has received it. A duplicate response to a retried READ takes carve space
like any other, so a retry counts as a new READ until the responses of the
first attempt have reached the host or are known to be lost.

The cap counts held cells on top of charged ones (check 3). Held cells are
cells written for frames not yet decided, cells of dropped frames not yet
returned to the free lists and cells of failed frames not yet released. Their
number, with the cells that admitted frames write beyond their charges, never
exceeds ``H = 2 * NUM_PORTS * ceil(MAX_FRAME / 64)`` with the largest
``MAX_FRAME`` of the ports (288 cells in KP1 and 1,152 cells in KP4 at
9,216 bytes). The promises of the carve and of the headroom sizing rule hold
when ``SHARED_POOL`` plus every ``FLOOR``, ``HEADROOM`` and ``CARVE`` is at most
``16384 - 256 - H``.

Moving cells between the carve and another pool must be done in two commits:
shrink one pool and commit, wait until its usage (``CARVE_USED`` for a carve,
``SHARED_USED`` for the shared pool) is at or below the new size, then grow the
other and commit again. A single commit that shrinks one pool and grows another
overcommits the buffer until the old usage has drained, and in that time frames
of any class, lossless and carved ones included, can be dropped by the global
cap. Lowering or clearing ``CARVE`` alone is safe at any time. Carved packets
already charged stay in the carve until they are released, so
``carve_port_used`` can exceed ``CARVE`` until they drain, and every READ
response of the port misses the carve while it does.

QP context
==========

The block holds 4,096 QP entries, indexed by QPN bits 11 to 0.

=======  ==========  ===================================================================
Bits     Field       Meaning
=======  ==========  ===================================================================
0        VALID       entry installed
12:1     TAG         QPN bits 23 to 12
16:13    GEN         generation, counted by hardware
17       OVR_EN      override the scheduling priority
20:18    OVR_PRIO    scheduling priority when OVR_EN is set
34:21    LIMIT       credit limit in cells, 0 for none
49:35    OCC         occupancy in cells, buffered or held by the host
50       CNP_RECENT  a CNP was requested within the last interval
63:51    CNP_TIME    microsecond time of the last CNP request, modulo 8,192
=======  ==========  ===================================================================

Software reads and writes entries through ``QP_INDEX``, ``QP_DATA_LO``,
``QP_DATA_HI`` and ``QP_CMD``. A write sets VALID, TAG, OVR_EN, OVR_PRIO and
LIMIT from the data. When the write installs a QP (VALID goes from 0 to 1, or
the TAG changes with VALID set), GEN is incremented and OCC, CNP_RECENT and
CNP_TIME are cleared. Any other write keeps GEN, OCC and the CNP fields.
Clearing VALID removes the QP and keeps GEN, so a QP removed and installed again
has a new generation.

The QP occupancy counts cells charged to the QP and not yet returned by the
host. It rises at the admission of a frame that is not carved and falls on a
credit return, or when such a frame fails its checks (rollback). It saturates
at 32,767. A saturated occupancy no longer counts the cells above it, so the
host's later returns of them are clamped and counted in ``CR_UNDERFLOW``. A
credit return or rollback applies only when the entry is valid, its tag
matches and its generation equals the one carried, so operations for a removed
QP do not touch its successor. GEN is 4 bits and wraps after 16 installs, so
software must not install an entry a sixteenth time while the host holds
credits, or the buffer holds packets, of an earlier install of it.

=============================  ==============================================================
Credit return case             Action
=============================  ==============================================================
entry invalid or tag differs   ignored, ``CR_UNKNOWN_QP``
generation differs             ignored, ``CR_GEN_MISMATCH``
cells above the occupancy      occupancy set to 0, ``CR_UNDERFLOW`` and its interrupt cause
otherwise                      occupancy reduced by the cells
=============================  ==============================================================

A rollback whose generation or tag no longer matches is ignored and counted in
``UNCH_GEN_MISMATCH``. A rollback larger than the occupancy clamps at zero
without a counter.

The QP pipeline takes one operation a cycle. Header events go first, except in
reserved cycles and while a rollback waits. While a rollback waits, rollbacks
and header events take turns in the cycles that are not reserved: a rollback
goes ahead of a waiting header event when the last of the two kinds to enter
the pipeline was a header event, and after a rollback the next such cycle goes
to a waiting header event. Rollbacks therefore leave at least as fast as the
admissions that cause them, and a frame that fails its checks never holds up
the frames that complete after it. One cycle in every 16 can be reserved, and these cycles belong
in turn to rollbacks, credit returns, register commands and the ageing sweep. A
reserved cycle serves its owner when the owner waits, and otherwise a waiting
rollback, credit return or register command, in that order. When none of them
waits, the cycle is not reserved and header events may use it. The sweep waits
for every one of its own cycles and uses no other. Every waiting kind is
therefore served at least once in every 64 cycles, whatever the header events,
and while ``cr_tvalid`` is held high a credit return is accepted at least once
in every 64 cycles (outside reset, the QP memory clear and a Q-Channel stop).
In a cycle that is not reserved and has no header event, a waiting rollback
goes first, then a credit return, then a register command.

A header event that arrives in a reserved cycle or a rollback's turn, or
behind one, waits in a four-entry queue in front of the pipeline. At line rate the queue never fills.
A header event that arrives while four events wait and none of them enters the
pipeline is dropped before its QP lookup and counted, in the same cycle, in
``DROP_OVERRUN`` of its port and in the global ``DROP_OVERRUN``. Its frame is
rolled back like any dropped frame. Its drop decision keeps its
place among the decisions of its port. Such a drop is not counted in ``ADMIT``
or in a drop counter of a queue.

Operations on the QP entries take effect in the order in which they enter the
pipeline. When they arrive in the same cycle that order is header events,
rollbacks, credit returns, register commands, except in a reserved cycle or a
rollback's turn, when the served operation goes before the header event. Every operation sees the
complete effect of every operation ordered before it, including those still in
the pipeline.

ECN marking and CNP requests
============================

Each port has a 16-bit LFSR. Port p starts at ``0xACE1 xor p`` after reset. For
every admitted frame of the port whose ECN field is ECT(0) or ECT(1), the draw
is the current value, and the LFSR then steps once:
``next = (s >> 1) xor (0xB400 if s & 1 else 0)``. Other frames do not step it.

Two judgements are made on the same draw. The queue judgement uses the
accounting queue's occupancy before this frame's charge with its ``ECN_MIN``,
``ECN_MAX`` and ``ECN_SLOPE``. The QP judgement, only for RoCEv2 frames of a
known QP, uses the QP occupancy before this frame's charge with ``QP_ECN_MIN``,
``QP_ECN_MAX`` and ``QP_ECN_SLOPE``. A judgement with depth d is false when
``d < min``, true when ``d > max``, and otherwise true when
``(d - min) * slope > draw``, as unsigned integers. An ECT frame is marked when
either judgement is true or the QP limit forced it. Marked frames are counted in
``ECN_MARK`` and delivered with the CE codepoint.

The CE rewrite sets both ECN bits. For IPv4 the header checksum is updated
incrementally in ones' complement arithmetic, ``HC' = ~(~HC + ~m + m')`` over
the 16-bit word that holds the TOS. The ones' complement sum wraps to 0xFFFF
when the old checksum is exactly the ECN step, and the rewritten checksum is
then 0x0000, which is delivered as it is.
For IPv6 the traffic class is rewritten and there is no checksum.

An admitted RoCEv2 frame of a known QP that is marked, or that arrived with CE,
requests a CNP when CNP_RECENT is clear or when
``(now - CNP_TIME) mod 8192 >= CNP_INTERVAL``, where now is ``TIME_US``. The
request enters a four-entry FIFO toward ``cnp_t*``, the request on
``cnp_tdata`` included. It is counted in ``CNP_REQ`` and sets CNP_TIME to now
and CNP_RECENT. A request that finds the FIFO full is dropped, counted in
``CNP_DROP`` and leaves the entry unchanged. A full FIFO stays full in the
cycle in which ``cnp_tready`` takes its head. A background sweep clears
CNP_RECENT in every entry whose interval has passed. It takes one entry every
64 cycles and so visits every entry at least once every
262,144 cycles, whatever the load. With ``TICK_DIV`` of 64 or more that is
within 4,097 microseconds, so the 13-bit time never wraps into a false
suppression. Intervals above 4,095 microseconds are not supported.

Buffer
======

The buffer has eight banks of 2,048 cells. Each 64-bit lane of a cell is
stored with the eight check bits of a (72,64) Hsiao code, data in bits 63:0
and check bits in 71:64. Check bit j is the exclusive OR of the data bits
whose column has bit j set. Data bits 0 to 55 take the 56 bytes of weight three
as columns, in increasing order, and data bits 56 to 63 take 0x1F rotated left
by 0 to 7. A single-bit error is corrected and counted in ``ECC_CORRECTED``. A
double-bit error is counted in ``ECC_UNCORRECTABLE``, raises its interrupt
cause, and the packet is delivered with ``host_tuser`` bit 95 set on its last
beat. Cells are allocated in the lowest awake bank with a free cell that is
not being read. Data therefore packs into low banks. A bank with no stored
cell can sleep. Bank 0 never sleeps. With ``CTRL.SLEEP_EN`` set, all other
banks sleep once the buffer has held no cell for ``SLEEP_IDLE`` microseconds.
Clearing ``CTRL.SLEEP_EN`` wakes every bank. While traffic is present the block
keeps a spare awake bank with free cells and wakes banks ahead of need, so no
frame is lost to wake time. ``STATUS`` shows which banks are awake and which
hold cells. After reset the buffer holds no cell, and with ``CTRL.SLEEP_EN`` at
its reset value banks 2 to 7 are put to sleep in the first cycles, leaving
bank 0 and the spare bank 1 awake until ``SLEEP_IDLE`` has passed.

A cell is returned to its free list only in the cycle its data is read, so a
cell can never be reallocated before the read of its old contents.

Scheduling and host output
==========================

A frame that passes its checks is appended to its scheduling queue: port and
scheduling priority, which is OVR_PRIO for a RoCEv2 frame of a known QP with
OVR_EN set and the received priority otherwise. Frames of one queue leave in
arrival order. Queues are served by priority.

* Priorities whose ``STRICT_MASK`` bit is set are served first, highest
  priority first.
* The other priorities share the rest by deficit round robin with
  ``DRR_QUANTUM`` bytes per priority and round. A priority is served while its
  deficit is positive, and each packet's length is charged when its dequeue
  completes. Because a priority may be served again before its previous packet
  is charged, the deficit can go negative by up to two packets. The debt is
  carried into the next round, so the long-run share of busy priorities follows
  their quanta. A quantum of 0 never serves its priority.
* In KP4 the four port queues of one priority share the priority's deficit and
  are served round robin.

The order among frames of different queues is otherwise free, and the model
checks per-queue order and the strict-priority rule only. Each frame is
delivered whole, without its FCS, with metadata as given under Ports.

Host backpressure stops the output without loss. The host output holds up to
16 cells that have been read out of the buffer ahead of ``host_tready``, and
those cells are already released. While the host is stalled, the other frames
stay in the buffer and remain charged until their cells are read, so a queue's
occupancy can be up to 16 cells below the cells of its frames that the host has
not yet taken.

A frame is chosen by the rules above when it is dequeued, and dequeues run up to
two frames ahead of the frame whose cells are being read. So besides the frames
whose cells are held at the host output, up to two frames chosen before a
higher strict priority frame arrived can still leave ahead of it.

Queue-depth telemetry
=====================

A port can stamp two depths of each packet's accounting queue into the packet,
so that the host sees how full the queue was when the packet arrived and when
it left. The stamp is a 4-byte trailer that takes the place of the FCS, which
the host stream otherwise leaves out. A stamped packet of frame length F
(``host_tuser`` bits 18:5, without FCS) is delivered as F + 4 bytes, with the
trailer in bytes F to F + 3 and ``host_tuser`` bit 93 set on its first beat.
Bytes 0 to F - 1 are delivered exactly as without the trailer, so the ICRC, the
IP and UDP lengths and every checksum still hold over them, and the length
field stays F.

The trailer is a 32-bit word in network byte order, so byte F holds bits 31:24.

=======  ================  =====================================================
Bits     Field             Meaning
=======  ================  =====================================================
31:28    reserved          zero
27:14    ENQ_DEPTH         depth of the accounting queue at admission, in cells
13:0     DEQ_DEPTH         depth of the accounting queue at dequeue, in cells
=======  ================  =====================================================

Both depths exclude the packet's own cells, so ``DEQ_DEPTH - ENQ_DEPTH`` is the
net change of the queue while the packet waited. Each saturates at 16,383.

A stamped packet has one host beat for each cell it was stored in, that is
``ceil((F + 4) / 64)`` beats, and the last beat keeps ``(F + 3) mod 64 + 1``
bytes. For F modulo 64 of 61, 62, 63 or 0 that is one beat more than the same
packet without a trailer, and the trailer is split over the last two beats when
F modulo 64 is 61, 62 or 63. Without a trailer the packet is delivered as
given under Host packets, so software that leaves telemetry off sees no change.

Enable
------

``TELEM.EN`` of the packet's ingress port decides whether it is stamped. The bit
is sampled once for each packet, in the cycle its first cell is read from the
buffer, and the whole packet follows that sample. A write of the bit therefore
applies to packets still in the buffer, and not to packets whose cells were
already read into the host output. Let B be the cycle in which
``s_axil_bvalid`` of the write rises. A packet whose first beat was offered to
the host before B takes the old value. A packet whose first beat is offered
after the host has accepted 24 beats from cycle B on takes the new value. A
packet in between takes one of the two, whole. The bit resets to 0.

Enqueue depth
-------------

ENQ_DEPTH is the occupancy of the accounting queue (Pools) before the packet's
own charge, the value that the queue judgement of ECN marking uses. It is taken
for every admitted packet, ECT or not, RoCEv2 or not. A packet whose QP has a
priority override is scheduled from another queue, but both of its depths are
those of its accounting queue (port, received priority).

Dequeue depth
-------------

DEQ_DEPTH is the occupancy of the accounting queue in the cycle the packet's
first cell is read from the buffer, less the packet's stored cells
``c = ceil((F + 4) / 64)``, and 0 if that is negative. The occupancy there
includes the release of every cell read before that cycle and excludes the
release of the packet's own first cell. The surplus of a frame charged more
cells than it holds (Release) leaves the counters before its first cell is
read, so at that cycle the packet's own charge is c, and DEQ_DEPTH counts the
cells of the other packets charged to the queue.

Exact values
------------

Neither sample cycle is visible at the ports. The block decides a frame, and
releases the charge of a frame that fails its checks, no later than 64 cycles
(KP1) or 1,024 cycles (KP4) after the acceptance of the frame's last beat. A
cell is released when it is read, which is no later than the offer of its own
host beat and no earlier than the offer of the host beat 24 beats ahead of it
in the host stream. A stored cell without a host beat of its own (the last cell
of a packet without a trailer whose F modulo 64 is 61, 62, 63 or 0) is released
no later than the offer of the packet's last host beat. The surplus of a frame
charged more cells than it holds is released after the acceptance of the
frame's last beat and before its first cell is read, so no later than the
offer of its first host beat. From these points the depths are exact under the
following conditions.

* ENQ_DEPTH is exact when, from the first beat of the earliest frame of the
  queue still charged to the packet's admission decision, no cell of the queue
  is read and no charge of the queue is released. It then equals the sum of
  the charges n of the frames of the queue admitted before the packet. This
  holds when the host output is full and ``host_tready`` is low, and every
  frame of the queue is an IP frame that passes its checks and is charged the
  cells it is stored in.
* DEQ_DEPTH is exact when arrivals have stopped before the packet's first cell
  is read and every packet of its accounting queue is in one scheduling queue.
  Let S be the cycle 64 (KP1) or 1,024 (KP4) cycles after the last beat
  accepted at any port, with no beat accepted from then until the packet's
  first host beat. A packet whose first host beat is offered after the host has
  accepted 24 beats from S on has a DEQ_DEPTH equal to the stored cells of the
  packets of its accounting queue that follow it in the buffer.

Under mixed traffic both samples fall in the window from the acceptance of the
packet's first beat to the offer of its first host beat, and each depth lies
between the smallest and the largest occupancy of the accounting queue in that
window, less c for DEQ_DEPTH. A frame of the queue is charged no earlier than
the acceptance of its first beat and no later than the decision bound above,
and its cells and any failed charge leave by the release points above. The
ordering rules of Where requests meet settle a change that lands in the sample
cycle.

Other cases
-----------

===========================================  ===============================================
Case                                         Trailer
===========================================  ===============================================
packet that is not RoCEv2                    stamped like a RoCEv2 packet
packet marked CE by this block               stamped, the rewrite is in bytes before F
packet with an uncorrectable ECC error       stamped, and bit 95 is set on its last beat
one-beat packet (F of 60)                    one beat of 64 bytes, trailer in bytes 60 to 63
queue in drop mode (storm watchdog)          its dropped frames stamp nothing, its packets
                                             already buffered are stamped as usual
frame dropped or rolled back                 never delivered, stamps nothing
QP removed while its packets are buffered    stamped as usual, depths of the accounting queue
reset                                        ``TELEM.EN`` returns to 0, buffered packets are lost
===========================================  ===============================================

PFC generation
==============

PFC state is kept per lossless queue and follows ``pfc_occupancy`` (Pools),
which leaves out carved cells. A queue enters XOFF when an admitted frame's
charge takes its ``pfc_occupancy`` above ``FLOOR + XOFF``, or when any part of
the charge goes to headroom. A carved charge never does either. A queue leaves
XOFF when it holds no headroom cells, its ``pfc_occupancy`` is below ``FLOOR +
XON``, or is zero, and no frame of the queue is being decided. A priority
removed from ``CFG.LOSSLESS`` leaves XOFF, and so does a queue that the storm
watchdog puts in drop mode.

The XOFF state follows the counters with a lag, and the pool check under
Admission reads the state, not the counters. A frame's charge is in the
counters from the cycle after its decision. A queue enters XOFF in the third
cycle after the decision whose charge takes it there, so a frame of the same
queue decided in either of the two cycles between still finds it out of XOFF
and is charged by the shared check. A queue leaves XOFF in the cycle after one
in which its counters meet the condition for leaving and no header event of the
queue is decided. Every header event of the queue holds the leave in the cycle
of its decision, whether the frame is then charged or dropped, but a header
event dropped before its QP lookup holds nothing. A frame that finds the queue
in XOFF therefore has its charge in the counters before the queue can leave,
and a headroom charge keeps the queue in XOFF until its cells are released.
When an entry and a leave fall in the same cycle, the queue stays in XOFF.

Removal from ``CFG.LOSSLESS`` takes a queue out of XOFF in the cycle after the
new mask is active, and the storm watchdog takes it out in the cycle in which
drop mode begins. Neither waits for a decision or for headroom cells. A charge
decided before such a leave does not bring the queue back into XOFF, because a
priority outside ``CFG.LOSSLESS`` and a queue in drop mode never enter XOFF.

A PFC frame is requested when a priority enters XOFF, when one leaves XOFF, and
when the port's refresh timer expires while any priority is in XOFF. The timer
restarts at the grant of every frame that carries an XOFF. While a priority
is still in XOFF, ``pfc_req`` then rises again in cycle G + ``REFRESH``, where
G is the grant cycle, or in the cycle after the frame's ``pfc_tlast`` is
accepted when that is later. Software sets ``REFRESH`` below the pause time
that ``PAUSE_QUANTA`` gives at the port's line rate (one quantum is 5.12 ns at
100 Gb/s and 20.48 ns at 25 Gb/s). A crossing in the same cycle as the timer
expiry gives one frame with both.

The request for an XOFF frame is high in the cycle in which the queue enters
XOFF, the third cycle after the decision that crosses the threshold. When that
cycle falls between the grant of a PFC frame of the port and the acceptance of
its ``pfc_tlast``, the request rises in the cycle after that acceptance. Counted from the MAC,
let A be the cycle in which the beat that completes the crossing frame's
second cell (its only cell in a frame of one cell) is accepted, and M the
cycle in which the merge takes that cell from the port's cell queue. The
frame's header event follows in cycle M + 4 and waits at most four cycles in
the header queue of the QP pipeline, or eight while rollbacks wait and take
their turns (QP context), so ``pfc_req`` is high by cycle M + 13, or M + 17
while rollbacks wait.
In KP1, M is A + 4 (A + 3 for a frame of one cell). In KP4, M is at most
A + 4c + 6, where c is the number of cells ahead of that cell in the cell queue
when it is written, the frame's own first cell included. The wait therefore
grows with the cells that the port has queued (see Burst tolerance). With no
earlier frame in the queue, M is at most A + 10, and a full queue gives c of
128.

Every PFC frame carries all eight priorities of its port.

=======  ======  ===========================================================
Offset   Bytes   Content
=======  ======  ===========================================================
0        6       destination 01-80-C2-00-00-01
6        6       source, the port's MAC address (``MAC_HI`` bits 15:8 first)
12       2       EtherType 0x8808
14       2       opcode 0x0101
16       2       class-enable vector, bit i for priority i
18       16      eight pause times, priority 0 first
34       26      zero
=======  ======  ===========================================================

Fields are big-endian. A priority in XOFF has its enable bit set and time
``PAUSE_QUANTA``. A priority that has left XOFF since the port's last frame has
its enable bit set and time 0. Other priorities have enable bit and time 0.
Frames with at least one XOFF are counted in ``PFC_XOFF_FRAMES``, others in
``PFC_XON_FRAMES``.

The storm watchdog is on when ``WATCHDOG_TIME`` is not zero. A queue that stays
in XOFF for more than ``WATCHDOG_TIME`` ticks of ``TIME_US`` with no cell read
from it enters drop mode. Counted from the later of the first cycle in XOFF and
the cycle after the last cell read, drop mode begins no earlier than
``WATCHDOG_TIME x TICK_DIV + 2`` cycles and no later than
``(WATCHDOG_TIME + 1) x TICK_DIV + 1`` cycles, where a ``TICK_DIV`` of 0 counts
as 1, while both keep their values. Queues of the block that trip in the same
cycle enter drop mode one a cycle, lowest qid first. The queue leaves XOFF in
the cycle drop mode begins, and the request for its XON frame is high in that
cycle by the same rule. Entering drop mode
counts ``STORM`` and raises its interrupt cause. In drop mode the queue's
arrivals are dropped with reason ``DROPMODE``. Drop mode ends when the queue's
``pfc_occupancy`` reaches zero. A carved cell read from the queue counts as a
cell read for the watchdog.

Headroom sizing
---------------

Headroom must hold everything the partner can send after the threshold
crossing, for every lossless priority of the port at once, because the pool is
per port and one priority's headroom cells stay in it while the host is
stalled. For each lossless priority the allowance is

* two maximum frames, ``2 * ceil(MAX_FRAME / 64)`` cells: one that the local
  MAC is sending when the PFC request is made, and one that the partner has
  started when its response delay ends;
* the bytes on the wire during the M - A + 17 cycles that the block may take
  from the acceptance of the beat that completes the crossing frame's second
  cell to its request (PFC generation), 21 cycles in KP1 and 4c + 23 in KP4
  with c at the largest that the port's traffic builds, the partner's response
  delay, the cable delay in both directions and the PFC frame itself (84 bytes
  with preamble and gap), taken at the worst packing of 85 wire bytes for each
  2 cells, so ``2 * ceil(bytes / 85)`` cells.

``HEADROOM`` must be at least the sum of the allowances of the port's lossless
priorities, and ``SHARED_POOL`` plus all floors, headroom and carves must not
exceed 16,384 - 256 - H cells, with H as given under READ response carve. With
these settings no lossless frame is dropped.

PFC reception
=============

Each port takes the partner's PFC frames off its MAC receive stream and turns
them into the pause level ``tx_pause`` for the NIC's own transmit side. These
frames never become cells, and never reach the parser, the buffer or the host.

Control frames
--------------

A frame is a MAC control frame when its port is in sync, its first beat holds at
least 14 bytes and its bytes 12 and 13 are 0x88 and 0x08. This is decided on
the first beat, whatever ``CTRL.PORT_EN`` says. A frame with a VLAN tag has its
TPID there, so a tagged frame with EtherType 0x8808 after its tags is a data
frame, which goes to the default priority as a frame that is not IP. A control
frame produces no cell, is never cut at ``MAX_FRAME`` and is not counted in
``RX_FRAMES``. At its last beat it is counted once, in the first row that
matches.

===========  ================================================================  ====================
Case         Rule                                                              Counter
===========  ================================================================  ====================
runt         fewer than 64 bytes including FCS                                 ``DROP_RUNT``
FCS error    ``tuser`` high on the last beat                                   ``DROP_FCS``
acted on     exactly 64 bytes including FCS, destination 01-80-C2-00-00-01     ``PFC_RX_FRAMES``
             or the port's MAC address when not zero, opcode 0x0101
consumed     any other control frame, 802.3x PAUSE (opcode 0x0001) included    ``CTRL_DISCARD``
===========  ================================================================  ====================

The port's MAC address is the one that PFC frames are sent from, with
``MAC_HI`` bits 15:8 as destination byte 0 and ``MAC_LO`` bits 7:0 as byte 5.
Both registers reset to zero. A destination equal to the port's MAC address is
acted on only while that address is not zero, so until software sets an
address only 01-80-C2-00-00-01 is acted on, and a PFC frame to
00-00-00-00-00-00 is consumed and counted in ``CTRL_DISCARD``. A frame's
destination is compared with the address that the two registers hold in the
cycle after its first beat is accepted, and a write is in force from the cycle
in which its ``s_axil_bvalid`` rises. Between the two writes of a new address
the registers hold a mix of the old and the new, so software changes the
address while the partner is quiet or accepts that frames in that window may
be consumed.
A frame that starts while the port is out of sync is discarded as given under
Frame boundaries, whatever its EtherType. These rules hold on a disabled port
too, because a port follows frame boundaries while disabled, so pause reception
goes on while software has the receive path off. A control frame takes a beat
a cycle like any frame, and back-to-back 64-byte control frames at the full
beat rate are all acted on.

An acted-on frame carries a class-enable vector in bytes 16 and 17 and eight
pause times in bytes 18 to 33, priority 0 first, all big-endian. Bit i of the
vector (bits 15 to 8 are ignored) selects priority i. The frame counts once in
``PFC_RX_XOFF[i]`` for each priority i whose bit is set with a time above zero.

Pause timers
------------

Each port has a timer for each priority, counted in pause quanta of 512 bit
times. An acted-on frame loads the timer of every priority whose enable bit is
set with that priority's time, and leaves the other timers running. A time of 0
stops the timer. A priority is paused, and its bit of ``tx_pause`` is high,
while its timer runs and its bit of ``PFC_RX_EN`` is set. The timers run and
load whatever ``PFC_RX_EN`` holds, so setting a bit while the timer runs pauses
the priority for the rest of its time, and clearing a bit releases it at once.

The quantum is measured at the port's bit time, given by ``PFC_RX_RATE`` as R,
the bit times in one clock cycle in units of 1/256 bit. One quantum is
``Q = 131072 / R`` cycles, which need not be a whole number. The reset values
of R are 76,800 in KP1 (300 bits a cycle, 100 Gb/s at 3.0 ns) and 19,200 in
KP4 (75 bits, 25 Gb/s). A write that leaves the field at 0, after its byte
strobes, stores 1.

Let A be the cycle in which the last beat of an acted-on frame is accepted,
with time T for priority i, and let the priority's bit of ``PFC_RX_EN`` be set
throughout.

* For T above zero, ``tx_pause`` bit i is high in every cycle from A + 8 to
  A + T x Q, and low in cycle A + (T + 1) x Q + 8 and later, unless a later
  frame loads the timer again.
* For T of zero, bit i is low in cycle A + 8 and later.
* A later frame that loads the timer replaces these bounds with its own from its
  own cycle A. When its cycle A is no later than the last cycle in which the
  earlier pause must be high, and its time is above zero, bit i does not fall
  between the two pauses. It stays high from the first pause through the last
  cycle in which the later pause must be high. A later frame whose cycle A comes
  after that last cycle of the earlier pause can find the bit low for a few
  cycles before its own pause shows.

So the priority is held until at least the time asked has passed since cycle A,
and, at one rate, for at most one quantum and 8 cycles more. A time of 0xFFFF
works like any other. A write to ``PFC_RX_EN`` takes effect on ``tx_pause``
within 8 cycles of ``s_axil_bvalid`` of the write rising.

A write to ``PFC_RX_RATE`` is in force from the cycle in which its
``s_axil_bvalid`` rises. It changes the pace of the timers that run, which keep
the part of a quantum they have counted, and no timer is loaded or stopped by
it. With writes during a pause, the bounds take the following general form.
Let S(x, y) be the sum of R over the cycles x + 1 to y, each with the R in
force in that cycle. For T above zero, bit i is high in every cycle c from
A + 8 in which S(A, c) is at most T x 131072, and low in every cycle c in
which S(A + 1, c - 7) is at least (T + 1) x 131072. With one R throughout,
these are the bounds above.

Stuck pause watch
-----------------

Each priority has a watch that counts microsecond ticks (``TIME_US``) while its
bit of ``tx_pause`` stays high without a break, and restarts when the bit falls.
With ``PFC_RX_LIMIT`` of the port above zero, a priority that stays paused for
more than ``PFC_RX_LIMIT`` ticks sets its bit of ``PFC_RX_STUCK`` and raises
the ``PFC_RX_STUCK`` interrupt cause, once for each unbroken pause. Counted from
the cycle in which the bit of ``tx_pause`` rises, the status bit is set no
earlier than ``PFC_RX_LIMIT x TICK_DIV`` cycles and no later than
``(PFC_RX_LIMIT + 2) x TICK_DIV + 8`` cycles, where a ``TICK_DIV`` of 0
counts as 1 because the tick then comes in every cycle. The window holds while
``PFC_RX_LIMIT`` and ``TICK_DIV`` keep their values from the rise. A write of
``PFC_RX_LIMIT`` during a pause is compared with the ticks already counted, so
a limit that the pause has passed sets the bit at the next tick. Clearing the status bit while
the pause goes on leaves it clear until the priority is released and is stuck
again. Software can then clear the priority's bit of ``PFC_RX_EN``.

Reset, disable and stop
-----------------------

A reset of the block clears every timer and drives ``tx_pause`` low, in reset
and in the first cycle after it, so the pause state that the partner asked for
is lost. The NIC transmit scheduler must therefore be reset with the block, or
hold its PFC-enabled priorities for one maximum pause time (65,535 quanta)
after the block's reset. Frames accepted after the reset are acted on as
usual.

The Q-Channel denies a stop while any pause timer of any port runs, whatever
``PFC_RX_EN`` holds, because a stopped clock would hold ``tx_pause`` high past
the time asked, and ``qactive`` is high while a timer runs. A stop is accepted
with no timer running even when pause reception is enabled. A request may also
be denied in the cycle after the last timer stops and while a pause event is on
its way from the MAC to the timers, an event with every time 0 included. A PFC
frame that arrives during an accepted stop waits in the MAC, and ``qactive``
rises from its ``tvalid``. Once the clock controller raises ``qreqn``, the
frame's ``tx_pause`` bits are high within 16 cycles of the first rising edge of
``clk`` at which ``qreqn`` is high, on both builds, when that frame is the
first that the MAC offers after the stop and its beats are offered in back-to-back
cycles. When the MAC offers data frames ahead of it, also in back-to-back beats,
the bound grows by one cycle for each of their beats. That bound is the synchronizer, the return to run, the
frame's beats and the 8 cycles above, and it is added to the clock
controller's own wake time in the partner's delay budget. After a reset, which
stops the block, the frame also waits for ``QP_INIT_DONE``.

Registers
=========

Access types are RW (read and write), RO (read only; writes are ignored with
OKAY), W1C (write one to clear) and WO (reads return 0). An access to an
address not listed returns SLVERR, and a read returns zero data with it. In KP1
the blocks of ports 1 to 3 are not present. Registers marked shadowed are
written to a shadow copy and take effect only when ``COMMIT`` is written, which
copies every shadowed register to the active set. Reads of a shadowed register
return the shadow.

Every header event is judged wholly under one active set, the one before the
COMMIT or the one after it. Let B be the cycle in which ``s_axil_bvalid`` of
the COMMIT write rises. A header event that enters the QP pipeline in cycle B
or later is judged under the new set, in every admission check, in the split
of its charge and in its ECN judgements. One that entered before B is judged
under the old set.

The PFC pause state is not part of a decision. Its tests use ``FLOOR``,
``XOFF`` and ``XON`` of the new set from cycle B + 1. A header event is decided
in the second cycle after it enters the QP pipeline, and the XOFF entry test
for its charge is made in the cycle after its decision. The charges of frames
that entered in cycles B - 2 and B - 1 are therefore tested against the new
thresholds, although the frames were judged under the old set.

Global registers
----------------

=======  ==============  ====  ========  ======================================================
Offset   Name            Type  Reset     Fields
=======  ==============  ====  ========  ======================================================
0x000    ID              RO    see text  0x4B5000NN, NN = NUM_PORTS
0x004    CTRL            RW    0x100     [3:0] PORT_EN, [8] SLEEP_EN
0x008    STATUS          RO    --        [0] QP_INIT_DONE, [1] Q_STOPPED, [15:8] BANK_AWAKE,
                                         [23:16] BANK_LIVE
0x00C    INT_STATUS      W1C   0         [6:0] interrupt causes
0x010    INT_ENABLE      RW    0         [6:0] cause enables
0x014    TICK_DIV        RW    333       [15:0] cycles per microsecond
0x018    COMMIT          WO    --        [0] copy shadowed registers to the active set
0x01C    SHARED_POOL     RW    0         [14:0] shared pool cells, shadowed
0x020    CNP_INTERVAL    RW    50        [12:0] minimum CNP interval in microseconds
0x024    WATCHDOG_TIME   RW    0         [15:0] storm watchdog in microseconds, 0 = off
0x028    SLEEP_IDLE      RW    100       [15:0] empty time before bank sleep, microseconds
0x02C    STRICT_MASK     RW    0         [7:0] strict priorities
0x030    QP_ECN_MIN      RW    0x7FFF    [14:0] shadowed
0x034    QP_ECN_MAX      RW    0x7FFF    [14:0] shadowed
0x038    QP_ECN_SLOPE    RW    0         [15:0] shadowed
0x040    DRR_QUANTUM[i]  RW    2048      [15:0] bytes, priority i at 0x040 + 4i
0x060    QP_INDEX        RW    0         [11:0] QP entry index
0x064    QP_DATA_LO      RW    0         entry bits 31:0
0x068    QP_DATA_HI      RW    0         entry bits 63:32
0x06C    QP_CMD          RW    0         write 1 reads the entry into QP_DATA, write 2 writes
                                         QP_DATA to the entry; read [0] BUSY
0x070    TIME_US         RO    0         [15:0] microsecond time
0x074    BUF_USED        RO    0         [14:0] cells not in a free list
0x078    CHARGED         RO    0         [14:0] charged cells
0x07C    SHARED_USED     RO    0         [14:0] shared_total, cells charged to the shared pool
=======  ==============  ====  ========  ======================================================

In KP1, ``CTRL.PORT_EN`` bits 3:1 read and write and have no effect.
``STATUS.Q_STOPPED`` always reads 0, because the block accepts a stop only
with no register access open and accepts none while stopped.

A QP command written while ``QP_CMD.BUSY`` is set is ignored. ``QP_DATA`` is
updated by a read command when BUSY falls.

Port registers
--------------

Port p's block starts at ``0x1000 + 0x400 * p``.

=======  ==============  ====  ==========  ===================================================
Offset   Name            Type  Reset       Fields
=======  ==============  ====  ==========  ===================================================
0x000    CFG             RW    0           [0] TRUST_DSCP, [3:1] DEFAULT_PRIO, [15:8] LOSSLESS
0x004    MAX_FRAME       RW    9216        [13:0] bytes including FCS, 64 to 16,320
0x008    MAC_LO          RW    0           MAC address bits 31:0
0x00C    MAC_HI          RW    0           [15:0] MAC address bits 47:32
0x010    PCP_MAP         RW    0xFAC688    priority of PCP i in [3i+2:3i]
0x014    PAUSE_QUANTA    RW    0xFFFF      [15:0] pause time sent in XOFF
0x018    REFRESH         RW    50000       [19:0] refresh period in cycles
0x01C    HEADROOM        RW    0           [14:0] headroom cells, shadowed
0x020    DSCP_MAP[k]     RW    see text    DSCP 8k+i at [3i+2:3i], k at 0x020 + 4k
0x040    PFC_RX_EN       RW    0           [7:0] pause reception enable per priority
0x044    PFC_RX_RATE     RW    see text    [16:0] bit times per cycle, 8 fraction bits
0x048    PFC_RX_LIMIT    RW    0           [15:0] stuck pause limit in microseconds, 0 = off
0x04C    PFC_RX_PAUSE    RO    0           [7:0] the port's bits of ``tx_pause``
0x050    PFC_RX_STUCK    W1C   0           [7:0] stuck pause status per priority
0x054    TELEM           RW    0           [0] EN, telemetry trailer on the port's packets
0x058    CARVE           RW    0           [13:0] READ response carve in cells, shadowed
0x05C    CARVE_USED      RO    0           [13:0] carve_port_used, cells charged to the carve
=======  ==============  ====  ==========  ===================================================

``DSCP_MAP`` resets so that every DSCP maps to its class selector (DSCP >> 3).
A read of ``PFC_RX_PAUSE`` returns ``tx_pause`` as it stood in one cycle
between the acceptance of the read address and the rise of ``s_axil_rvalid``.
A value written to ``MAX_FRAME`` above 16,320 is stored as 16,320 and one below
64 as 64, so a frame never needs more than 255 cells and a runt is never cut.
``CARVE`` is part of the shadowed set, so the carve check of every header event
uses the ``CARVE`` of the one active set that the event is judged under.
``CARVE_USED`` and ``SHARED_USED`` return the counter as it stood in one cycle
between the acceptance of the read address and the rise of ``s_axil_rvalid``.

Queue registers
---------------

Queue (p, i) has its block at ``0x1000 + 0x400 * p + 0x100 + 0x20 * i``. All of
them are shadowed.

=======  ==========  ====  ======  =================================================
Offset   Name        Type  Reset   Fields
=======  ==========  ====  ======  =================================================
0x00     FLOOR       RW    0       [14:0] reserved cells
0x04     ALPHA       RW    0       [3:0] signed shift of the dynamic threshold
0x08     XOFF        RW    0x7FFF  [14:0] XOFF threshold above the floor
0x0C     XON         RW    0       [14:0] XON threshold above the floor
0x10     ECN_MIN     RW    0x7FFF  [14:0]
0x14     ECN_MAX     RW    0x7FFF  [14:0]
0x18     ECN_SLOPE   RW    0       [15:0]
=======  ==========  ====  ======  =================================================

Statistics
----------

Counters are 64 bits and read only. They are cleared by reset only and wrap at
2^64. Reading the low word of a counter returns it and copies the high word of
the same counter into a holding register. Reading any high word returns the
holding register, so a low read followed by a high read gives a consistent
64-bit value.

A register read of any counter returns its data within 16 cycles of the read
address being accepted, whatever counter events arrive meanwhile, even one in
every cycle.

Port p's counters are at ``0x2000 + 0x100 * p + 8 * i`` (low word) and
``+ 4`` (high word).

====  ======================  ===========================================================
i     Name                    Counts
====  ======================  ===========================================================
0     RX_FRAMES               data frames started while the port was enabled
1     DROP_RUNT               runts
2     DROP_FCS                frames with an FCS error
3     DROP_OVERSIZE           frames cut at MAX_FRAME
4     DISCARD_SYNC            frames discarded because their start was not seen
5     DROP_IPCSUM             IPv4 header checksum failures
6     DROP_ICRC               ICRC failures
7     DROP_LENGTH             length mismatches
8     DROP_UNKNOWN_QP         RoCEv2 frames for an unknown QP
9     ADMIT                   admitted frames
10    ECN_MARK                frames marked CE
11    QP_LIMIT_MARK           lossless frames over their QP limit
12    CNP_REQ                 CNP requests issued
13    CNP_DROP                CNP requests dropped on a full FIFO
14    PFC_XOFF_FRAMES         PFC frames with at least one XOFF
15    PFC_XON_FRAMES          PFC frames without XOFF
16    DROP_OVERFLOW           frames dropped because the port's cell queue was full
17    DROP_OVERRUN            frames dropped because the admission queue was full
18    PFC_RX_FRAMES           PFC frames received and acted on
19    CTRL_DISCARD            control frames consumed without action
20+i  PFC_RX_XOFF[i]          acted-on PFC frames with class-enable bit i set and a time
                              above zero for priority i, i from 0 to 7
28    CARVE_ADMIT             READ responses admitted to the carve
29    CARVE_MISS              READ responses that reached the carve check, did not fit
                              and found ``CARVE`` not zero
====  ======================  ===========================================================

Global counters are at ``0x2400 + 8 * i``.

====  ======================  ===========================================================
i     Name                    Counts
====  ======================  ===========================================================
0     HOST_PKTS               packets delivered to the host
1     CR_UNKNOWN_QP           credit returns for an unknown QP
2     CR_GEN_MISMATCH         credit returns with a stale generation
3     CR_UNDERFLOW            credit returns clamped at zero
4     UNCH_GEN_MISMATCH       rollbacks for a removed QP
5     ECC_CORRECTED           cells with a corrected error
6     ECC_UNCORRECTABLE       cells with an uncorrectable error
7     DROP_NO_FREE_CELL       cells dropped with no free cell
8     STORM                   queues put into drop mode
9     DROP_OVERRUN            frames dropped because the admission queue was full, all ports
====  ======================  ===========================================================

Drop counters per queue and reason are at ``0x3000 + 0x20 * qid + 8 * reason``
with reasons 0 ``POOL``, 1 ``CAP``, 2 ``QPLIMIT`` and 3 ``DROPMODE``.

Interrupts
----------

====  ====================  =======================================================
Bit   Cause                 Raised by
====  ====================  =======================================================
0     LOSSLESS_DROP         a lossless frame dropped for headroom or cap
1     CR_UNDERFLOW          a credit return clamped at zero
2     ECC_UNCORRECTABLE     a double-bit error in a data bank
3     NO_FREE_CELL          a cell dropped with no free cell
4     STORM                 a queue entering drop mode
5     PARITY_FATAL          a parity error in a pointer memory, reset required
6     PFC_RX_STUCK          a received pause held past ``PFC_RX_LIMIT``
====  ====================  =======================================================

``irq`` is high while any cause is set in ``INT_STATUS`` with its bit set in
``INT_ENABLE``. It follows a change one cycle later.

Power management
================

The per-port receive state of KP4 is clocked only while its MAC offers data or
a frame of that port is in progress. PFC state is clocked while any priority of
its port is in XOFF or drop mode, a timer runs or a request is pending. The
pause timers of a port are clocked while one of them runs, a frame is acted on
or a watch runs, and the control frame decoder while its MAC offers data or a
frame is in progress, whatever ``CTRL.PORT_EN`` says. Other
register groups are clock gated by their valid or write strobe.

The Q-Channel stops the block for the clock controller.

``qreqn`` may change at any time, because the clock controller is not
synchronous to ``clk``. It passes through a two-register synchronizer, so the
block acts on a change of ``qreqn`` at the second rising edge of ``clk`` after
it, or at the third when the change comes too close to the first edge to be
sampled there. ``qacceptn`` or ``qdeny`` answer at the next rising edge. A
pulse of ``qreqn`` that no rising edge samples is not seen.

* In run (``qreqn`` and ``qacceptn`` high), ``qreqn`` falling requests a stop.
* The block accepts by driving ``qacceptn`` low when no frame is in flight at
  any port, the buffer is empty, no PFC, CNP or credit operation is pending, no
  pause timer runs and no register access is open. Otherwise it drives ``qdeny`` high.
* A denied request ends when ``qreqn`` rises, and ``qdeny`` then falls.
* While stopped, ``mac_rx_tready``, ``cr_tready`` and the register port's
  ready outputs are low, and the clock may be stopped.
* ``qreqn`` rising ends the stop, and ``qacceptn`` rises.
* A reset stops the block. ``qacceptn`` and ``qdeny`` are low in every cycle
  of the reset and stay low after it until the block acts on ``qreqn`` high,
  so a reset released with ``qreqn`` low leaves the block stopped until
  ``qreqn`` rises. The block samples ``qreqn`` from the third rising edge of
  ``clk`` after ``rst_n`` rises, and ``qacceptn`` rises no earlier than the
  fifth.

``qactive`` is high while any ``mac_rx_tvalid``, ``cr_tvalid``,
``s_axil_awvalid``, ``s_axil_wvalid`` or ``s_axil_arvalid`` is high, a pause
timer runs, or the block is busy. It is driven without a clock, so a register access or a credit
return wakes a stopped block.

Where requests meet
===================

=============================================  =============================================
Requests                                       Outcome
=============================================  =============================================
two operations on one QP entry in any cycles   each sees all earlier ones, in the order
                                               they enter the QP pipeline (see QP context)
charge and releases on one queue in a cycle    all applied, summed, releases before the
                                               charge
dequeue of a queue's only packet and a         both take effect, and the new packet is
commit to that queue in one cycle              delivered next
a write and a read of one bank in one cycle    the write goes to another awake bank, or
                                               the read waits one cycle; data is unchanged
a threshold crossing and a refresh expiry      one frame carrying both
a pause state change while a request waits     carried by the frame sent at the grant
a queue's decision and its leave from XOFF     the queue stays in XOFF; it is out of XOFF
                                               at the earliest in the second cycle after
                                               the decision
a register write and a COMMIT                  the write lands in the shadow; it is active
                                               only after a later COMMIT
a COMMIT and an admission decision             the decision takes the whole old set or the
                                               whole new set, the new one from the header
                                               event that enters the QP pipeline in the
                                               cycle ``s_axil_bvalid`` rises (see Registers)
a counter event and a read of that counter     the read returns the value before or after
                                               the event; none is lost
a credit return and a header event of one QP   header event first, except in a reserved
                                               cycle of the QP pipeline
a header event and a full header queue         event dropped before its lookup, counted,
                                               frame rolled back
a CNP request and a full FIFO                  request dropped, counted, entry unchanged
a PFC frame acted on in the cycle a timer of   the load wins: the timer takes the new
the same priority expires                      time, and ``tx_pause`` does not fall
                                               between the two
a ``PFC_RX_EN`` write and a PFC frame acted    both take effect: the timer loads, and
on in one cycle                                ``tx_pause`` follows the new enable
PFC frames acted on at all four KP4 ports in   each port loads its own timers in that
one cycle                                      cycle, and every counter counts each
                                               frame
a stuck pause and a write of one to its        the bit stays set
``PFC_RX_STUCK`` bit in one cycle
a packet's first cell read and a charge,       the order is free: DEQ_DEPTH includes the
surplus release or rollback release of its     change or not; releases of cells read
accounting queue in one cycle                  earlier are always included
a packet's admission decision and a release    the order is free: ENQ_DEPTH includes the
of its accounting queue in one cycle           release or not
a ``TELEM`` write and the cycle a packet       the packet takes the old or the new value,
samples it                                     whole
a COMMIT that lowers or clears ``CARVE``       a decision judged under the old set stays
while a carved decision is in the admission    carved and charged to the carve; its cells
pipeline                                       leave the carve when released, so
                                               ``CARVE_USED`` may exceed ``CARVE`` until
                                               they drain, and the port's READ responses
                                               miss the carve meanwhile
a release of carved cells and a carve charge   both applied and summed, none lost; the check
of one queue or port in one cycle              of that cycle's decision sees the release or
                                               not (the order is free), and a charge decided
                                               in the next cycle sees both
a rollback release of a carved packet and a    the order is free: the check sees the
carve check of its port in one cycle           released cells or not; they are back in the
                                               carve by the third cycle after the verdict
two carved decisions of one port in            the second sees the first one's charge
back-to-back cycles
a carved and an ordinary decision of one       each sees the other's charge in the pools
queue in back-to-back cycles                   that the other charged, and only there
=============================================  =============================================

Errors
======

=====================================================  ==============================================
Case                                                   Action
=====================================================  ==============================================
FCS error, runt, oversize                              drop, count per port
cell queue of a port full                              drop the frame, count per port
MAC beats before a frame boundary after reset          discard up to the boundary, count per port
bad IPv4 checksum, bad ICRC, length mismatch           drop, count per port
unknown QP                                             drop, count per port
admission reject in a lossy class                      drop, count per queue and reason
lossless frame with no headroom left or above the cap  drop, count, interrupt
no free cell at the write stage                        drop the frame, count, interrupt
credit return for an unknown QP or stale generation    ignore, count
credit return below zero                               clamp, count, interrupt
CNP FIFO full                                          drop the request, count
MAC control frame that is not an acted-on PFC frame    consume, count per port
received pause held past its limit                     status bit, interrupt
data bank single-bit error                             correct, count
data bank double-bit error                             deliver with the flag, count, interrupt
pointer memory parity error                            fatal interrupt, reset required
register access to an unmapped address                 SLVERR
=====================================================  ==============================================
