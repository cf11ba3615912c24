=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults that they could show. A second review of the plan, also from the
requirements and the plan only, added the cases marked R2. Every fault below
was fixed in the plan before or during design. The last column names the test
or run that covers the case. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Header events of one QP two cycles apart (64-byte frames at line rate):
       the second read meets the first write in the same cycle and one charge
       is lost. A credit return two cycles behind a header event loses its
       update the same way.
     - high
     - Four-stage QP pipeline. Every operation is compared with every
       operation from its read until its write completes, including a write in
       its own read cycle, and takes the youngest match.
     - not yet covered
   * - 2
     - The check stage held the forward mux, subtract, 16 x 16 multiply and
       compare, about 4.2 ns at the slow corner against 3.0 ns.
     - high
     - The ECN mark and the CNP interval test have a stage of their own, with
       the last-CNP time forwarded into it.
     - not yet covered
   * - 3
     - A QP removed and reinstalled with the same QPN receives the old QP's
       credit returns, which erase the new QP's charge.
     - high
     - The QP generation goes out in the host metadata and comes back with each
       credit return. Mismatches are ignored and counted.
     - not yet covered
   * - 4
     - Dequeue of a one-packet queue in the same cycle as a commit to it leaves
       the queue empty with a tail set, and the committed packet leaks.
     - high
     - Head and tail are updated in one place. The committing packet becomes
       the head and the old tail's descriptor write is dropped.
     - not yet covered
   * - 5
     - A lossless queue fails the dynamic shared check below its XOFF
       threshold and fills headroom with no XOFF sent.
     - high
     - A charge to headroom also enters XOFF. XOFF is left only with no
       headroom cells held and occupancy below XON.
     - not yet covered
   * - 6
     - The per-port idle clock gate froze PFC refresh and the watchdog on a
       port paused by its own XOFF.
     - high
     - Only receive state gates on receive idleness. PFC state stays clocked
       while any priority is in XOFF or drop mode, a timer runs or a request
       is pending.
     - not yet covered
   * - 7
     - A zero-payload RoCEv2 frame padded to 64 bytes failed the ICRC and the
       length check.
     - high
     - ICRC coverage ends at the L3 offset plus the IP length minus 4. Padding
       is allowed by the length check.
     - not yet covered
   * - 8
     - A port disabled in mid-frame left a charged chain waiting for a verdict
       forever, and the next frame was spliced onto it.
     - high
     - Disable ends the frame with an abort flag that forces a failed verdict
       and rollback. A disabled port keeps ``tready`` high and discards whole
       frames.
     - not yet covered
   * - 9
     - A reset in mid-frame made the tail of a jumbo frame look like a new good
       frame.
     - high
     - After reset and on enable a port discards up to the next ``tlast``
       unless it saw the frame start, and counts the discard.
     - not yet covered
   * - 10
     - Rollback pushes into the bank being allocated from and the free list
       cannot refill in time. Cells waiting for rollback were not counted
       against the cap.
     - high
     - Unordered free lists with a push bypassing into a pop, allocation from
       ready heads, and held uncharged cells counted against the cap.
     - not yet covered
   * - 11
     - A PFC frame waiting at a MAC that is sending a jumbo cannot be changed
       under AXI4-Stream rules, so a new XOFF waits about 984 cycles in KP4.
     - medium
     - Level request with a grant, and the frame is built from the live pause
       state at the grant. Headroom covers the MAC's current frame.
     - not yet covered
   * - 12
     - With the buffer nearly full the only bank with free cells may be the one
       being read for a long run, so steering alone starves the write stage.
     - medium
     - If no other awake bank can take the write, the write takes the read
       bank and the read waits a cycle.
     - not yet covered
   * - R2-1
     - Banks 0 to 6 are full. The walker reads cell X in bank 7 and frees it in
       the same cycle, a new cell must take bank 7, the read waits, and the
       bypassed free-list pop hands X to the write. The delayed read returns
       another packet's data with valid ECC.
     - high
     - A cell is returned to its free list only in the cycle its bank performs
       the read.
     - not yet covered
   * - R2-2
     - The buffer charges the FCS cell but the host sees only the length
       without FCS, so a tagged 1,086-byte frame is charged 18 cells and
       credited 17, leaking one cell per packet.
     - high
     - The host metadata carries the charged cell count, and credit returns
       must give back exactly that count.
     - not yet covered
   * - R2-3
     - With a QP priority override, the packets are charged and paused on the
       overridden priority while the partner keeps sending on the received
       one, so PFC pauses the wrong priority and lossless frames drop.
     - high
     - Buffer accounting, lossless treatment and PFC use the received
       priority, carried in the descriptor for release. The override selects
       only the scheduling queue.
     - not yet covered
   * - R2-4
     - The headroom rule omitted the partner's frame in progress and covered
       only one lossless priority of a port.
     - high
     - The sizing rule in the specification counts two maximum frames and the
       in-flight bytes at worst-case cell packing for every lossless priority
       of the port.
     - not yet covered
   * - R2-5
     - After a Q-Channel stop, a register access or a credit return cannot
       restart the clock, because ``qactive`` followed only MAC ``tvalid``.
     - high
     - ``qactive`` also follows the register and credit-return valid inputs,
       their ready outputs are low while stopped, and a stop is denied while a
       register access is open.
     - not yet covered
   * - R2-6
     - A short frame that a switch tagged after padding arrives at 64 bytes and
       was dropped as a length mismatch.
     - medium
     - Padding is allowed up to 60 bytes plus 4 bytes for each tag.
     - not yet covered
