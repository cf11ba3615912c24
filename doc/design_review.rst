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
     - Unit test ``qpctx_kp1`` and ``qpctx_kp4`` (``back_to_back_charges``)
       and top-level test ``top_credit_race``.
   * - 2
     - The check stage held the forward mux, subtract, 16 x 16 multiply and
       compare, about 4.2 ns at the slow corner against 3.0 ns.
     - high
     - The ECN mark and the CNP interval test have a stage of their own, with
       the last-CNP time forwarded into it.
     - ``make synth-admission_kp1`` and ``make synth-admission_kp4``, whose
       multiply stage figures are in the implementation notes.
   * - 3
     - A QP removed and reinstalled with the same QPN receives the old QP's
       credit returns, which erase the new QP's charge.
     - high
     - The QP generation goes out in the host metadata and comes back with each
       credit return. Mismatches are ignored and counted.
     - Top-level test ``top_qp_reinstall`` and unit test ``qpctx_kp1``
       (``remove_and_reinstall``).
   * - 4
     - Dequeue of a one-packet queue in the same cycle as a commit to it leaves
       the queue empty with a tail set, and the committed packet leaks.
     - high
     - Head and tail are updated in one place. The committing packet becomes
       the head and the old tail's descriptor write is dropped.
     - Unit tests ``link_kp1``, ``link_kp4`` and ``link_kp1_full``, which
       force the collision, and the bounded proof ``make
       formal-kp_link-bmc``.
   * - 5
     - A lossless queue fails the dynamic shared check below its XOFF
       threshold and fills headroom with no XOFF sent.
     - high
     - A charge to headroom also enters XOFF. XOFF is left only with no
       headroom cells held and occupancy below XON.
     - Unit tests ``admit_kp1`` (``headroom_boundary``) and ``pfc_kp1``
       (``headroom_charge_enters_xoff``), and top-level test
       ``top_pfc_corners`` (``lossy_rejected_beside_headroom``), where a full
       shared pool sends lossless frames below their threshold into headroom
       and the XOFF request is checked within 20 cycles.
   * - 6
     - The per-port idle clock gate froze PFC refresh and the watchdog on a
       port paused by its own XOFF.
     - high
     - Only receive state gates on receive idleness. PFC state stays clocked
       while any priority is in XOFF or drop mode, a timer runs or a request
       is pending.
     - Unit tests ``pfc_kp1`` and ``pfc_kp4``
       (``busy_follows_pause_work``), and top-level test
       ``top_pfc_corners_kp4`` (``one_port_paused``), where port 0 stays in
       XOFF while the other ports idle and then run at line rate, and every
       refresh is checked.
   * - 7
     - A zero-payload RoCEv2 frame padded to 64 bytes failed the ICRC and the
       length check.
     - high
     - ICRC coverage ends at the L3 offset plus the IP length minus 4. Padding
       is allowed by the length check.
     - Unit tests ``icrc_kp1`` and ``icrc_kp4`` (``padding_and_length``)
       and top-level test ``top_padding``.
   * - 8
     - A port disabled in mid-frame left a charged chain waiting for a verdict
       forever, and the next frame was spliced onto it.
     - high
     - Disable ends the frame with an abort flag that forces a failed verdict
       and rollback. A disabled port keeps ``tready`` high and discards whole
       frames.
     - Unit tests ``ingress_kp4`` (``disable_mid_frame``), ``parser_kp4``
       and ``icrc_kp4`` (``zero_byte_abort_cells``), and top-level test
       ``top_kp4_merge`` (``port_disabled_mid_frame``).
   * - 9
     - A reset in mid-frame made the tail of a jumbo frame look like a new good
       frame.
     - high
     - After reset and on enable a port discards up to the next ``tlast``
       unless it saw the frame start, and counts the discard.
     - Unit tests ``ingress_kp1`` (``reset_mid_frame``,
       ``enable_mid_frame``) and top-level tests ``top_reset``, ``top_resync``
       and ``top_kp4_resync``.
   * - 10
     - Rollback pushes into the bank being allocated from and the free list
       cannot refill in time. Cells waiting for rollback were not counted
       against the cap.
     - high
     - Unordered free lists with a push bypassing into a pop, allocation from
       ready heads, and held uncharged cells counted against the cap.
     - Unit tests ``link_kp1_full`` (``test_rollback_heavy``,
       ``test_one_bank``) and ``admit_kp1`` (``cap_boundary``), and
       top-level test ``top_pfc_corners``
       (``lossy_rejected_beside_headroom``), whose shared pool, floors and
       headroom add up to the cap while rejected jumbo frames arrive beside
       lossless headroom traffic. In top-level tests ``top_cap_held`` and
       ``top_kp4_cap_held`` the held cells of a failed jumbo frame alone take
       a frame over the cap.
   * - 11
     - A PFC frame waiting at a MAC that is sending a jumbo cannot be changed
       under AXI4-Stream rules, so a new XOFF waits about 984 cycles in KP4.
     - medium
     - Level request with a grant, and the frame is built from the live pause
       state at the grant. Headroom covers the MAC's current frame.
     - Unit test ``pfc_kp1`` (``frame_built_at_grant``) and top-level test
       ``top_pfc_partner``, whose MAC model delays its grant.
   * - 12
     - With the buffer nearly full the only bank with free cells may be the one
       being read for a long run, so steering alone starves the write stage.
     - medium
     - If no other awake bank can take the write, the write takes the read
       bank and the read waits a cycle.
     - Unit test ``buf_kp1`` (``forced_write_delays_read``,
       ``single_bank_full_rate``) and top-level test ``top_fill``.
   * - R2-1
     - Banks 0 to 6 are full. The walker reads cell X in bank 7 and frees it in
       the same cycle, a new cell must take bank 7, the read waits, and the
       bypassed free-list pop hands X to the write. The delayed read returns
       another packet's data with valid ECC.
     - high
     - A cell is returned to its free list only in the cycle its bank performs
       the read.
     - Unit tests ``buf_kp1`` (``forced_write_delays_read``) and
       ``link_kp1_full`` (``test_one_bank``).
   * - R2-2
     - The buffer charges the FCS cell but the host sees only the length
       without FCS, so a tagged 1,086-byte frame is charged 18 cells and
       credited 17, leaking one cell per packet.
     - high
     - The host metadata carries the charged cell count, and credit returns
       must give back exactly that count.
     - Top-level test ``top_credit_cells``.
   * - R2-3
     - With a QP priority override, the packets are charged and paused on the
       overridden priority while the partner keeps sending on the received
       one, so PFC pauses the wrong priority and lossless frames drop.
     - high
     - Buffer accounting, lossless treatment and PFC use the received
       priority, carried in the descriptor for release. The override selects
       only the scheduling queue.
     - Top-level tests ``top_pfc_partner``, ``top_pfc_partner_long``,
       ``top_pfc_partner_kp4`` and ``top_pfc_partner_kp4_long``, whose QP
       overrides priority 3 to 5 in every zero-loss case, and
       ``top_pfc_partner`` (``override_pauses_received_priority``), which
       checks the exact crossing frame on priority 3.
   * - R2-4
     - The headroom rule omitted the partner's frame in progress and covered
       only one lossless priority of a port.
     - high
     - The sizing rule in the specification counts two maximum frames and the
       in-flight bytes at worst-case cell packing for every lossless priority
       of the port.
     - Top-level tests ``top_pfc_partner`` and ``top_pfc_partner_kp4``
       (``lossless_partner_zero_loss``), with a partner response of 0
       cycles, and ``top_pfc_partner_long`` and ``top_pfc_partner_kp4_long``,
       with the longest response whose headroom fits the buffer. Headroom is
       set by the rule in all four. Top-level test ``top_pfc_corners``
       (``headroom_minimum_frames_kp1``) is a known issue: with minimum
       frames and a 128-byte ``MAX_FRAME`` the rule leaves out the bytes that
       arrive while the XOFF request is formed, and lossless frames drop.
   * - R2-5
     - After a Q-Channel stop, a register access or a credit return cannot
       restart the clock, because ``qactive`` followed only MAC ``tvalid``.
     - high
     - ``qactive`` also follows the register and credit-return valid inputs,
       their ready outputs are low while stopped, and a stop is denied while a
       register access is open.
     - Unit test ``csr_pm_kp1`` (``q_channel_accept_and_exit``), which
       stops the clock before the valid inputs rise.
   * - R2-6
     - A short frame that a switch tagged after padding arrives at 64 bytes and
       was dropped as a length mismatch.
     - medium
     - Padding is allowed up to 60 bytes plus 4 bytes for each tag.
     - Unit tests ``icrc_kp1`` and ``icrc_kp4`` (``padding_and_length``)
       and top-level test ``top_padding``.

Faults found in the RTL
=======================

The RTL was also read against the specification, and the top-level tests were
followed cell by cell where they failed. Rows D-14 to D-17 come from the
sign-off runs from an unknown start. D-14 to D-16 were traced in the RTL
started from X, and D-17 in the netlist. D-20 and D-21 came from a later
reading of the specification, and the top-level tests named in their rows
failed before the fix. D-22 came from reading the RTL against what a scan test
needs. D-23 came from a seeded random top-level test that failed on it. These
faults were found and fixed, except where the last column says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-1
     - ``MAX_FRAME`` of 16,383 bytes lets a frame take 256 cells, which the
       8-bit charge and cell counts cannot hold, so releases exceed charges.
     - high
     - ``MAX_FRAME`` is kept between 64 and 16,320 bytes, and ingress cuts a
       frame at 255 cells.
     - Unit tests ``ingress_kp1`` (``max_frame_above_cell_limit``) and
       ``csr_pm_kp1`` (``access_types``).
   * - D-2
     - ``cr_tready`` was high during reset and the cycles after it, so a
       credit return offered then was lost without a count.
     - medium
     - The credit intake holds ready low until the first cycle out of reset.
     - Unit test ``sched_kp1`` (``credit_ready_after_reset``) and top-level
       test ``top_reset``.
   * - D-3
     - A failed frame's rollback reads links in the bank that new cells fill,
       whose link write buffer stays full while cells arrive every cycle, so
       the rollback stalls and error frames at line rate fill the buffer.
     - high
     - The rollback frees cells from a log of the written cells and reads no
       links (F6).
     - Top-level tests ``top_errors``, ``top_oversize`` and ``top_fail_long``.
   * - D-4
     - A 60-byte non-IP frame is charged 144 cells and its surplus is released
       one cell per cycle, so such frames faster than one per 143 cycles build
       up charge.
     - medium
     - The second release port carries a cell count. A frame's surplus at
       commit and a failed frame's whole charge at its verdict are each
       released in one operation, split headroom, shared, floor, and summed
       with the cycle's other charge and release.
     - Top-level test ``top_padding``, unit tests ``admit_kp1`` and
       ``admit_kp4`` (``counted_release_order``,
       ``counted_release_meets_charge``), ``qpctx_kp1`` and ``qpctx_kp4``
       (``release_rollback_and_charge_meet``), and ``link_kp1``,
       ``link_kp4`` and ``link_kp1_full``, which check every counted release.
   * - D-5
     - The ageing sweep's steps in the QP pipeline counted as activity, so a
       quiet block denied about half of the Q-Channel stop requests, and an
       accepted stop could freeze a sweep step and hold ``qactive`` high with
       the clock stopped.
     - high
     - A sweep step no longer counts toward the QP pipeline's busy.
     - Top-level tests ``top_qchannel`` and ``top_kp4_qchannel``.
   * - D-6
     - The headroom sizing rule left out the bytes that arrive while the XOFF
       request is formed, so minimum frames at line rate with a small
       ``MAX_FRAME`` overflowed headroom sized by the rule.
     - high
     - The rule counts the cycles from the MAC beat that completes the
       crossing frame's second cell to the request (Interface specification,
       PFC generation).
     - Top-level test ``top_pfc_corners`` (``headroom_minimum_frames_kp1``).
   * - D-7
     - Dequeues run up to two frames ahead of the frame being read, which the
       specification did not say, so a strict priority frame could leave after
       lower ones chosen before it arrived.
     - low
     - The specification states the bound, and the design keeps it.
     - Top-level tests ``top_registers`` and ``top_kp4_registers``
       (``strict_priority_and_zero_quantum``).
   * - D-8
     - With a MAC beat every cycle on all four KP4 ports, above the rated
       25 Gb/s a port, the per-port accumulators overflow, frames are lost
       without a count and two were misparsed.
     - medium
     - Each port writes its cells into a queue of its own (128 cells in KP4)
       that the merge reads in round robin. A frame whose first cell finds
       fewer than two free entries is dropped whole, and every overflowed
       frame is counted in ``DROP_OVERFLOW``. The burst tolerance is stated
       in the specification.
     - Unit tests ``ingress_kp4_overload`` and ``ingress_kp4_burst``, and
       top-level tests ``top_kp4_rate_overload``, ``top_kp4_burst`` and
       ``top_kp4_burst_over``.
   * - D-9
     - An overflow after a frame's first cell ended the frame with a
       zero-byte abort cell as its second cell. The parser forms the header
       event from the second cell and reads bytes past its length as zero, so
       the QPN of an IPv6 RoCEv2 frame (BTH bytes 67 to 69) read as zero and
       the frame was counted in ``DROP_UNKNOWN_QP`` although its QP was
       installed. A disable at the same point did the same.
     - high
     - A frame's first cell is queued only with room for its second, and is
       not passed to the merge until its second cell is queued. A frame that
       ends before that is taken back from the queue and leaves no cell.
     - Unit tests ``ingress_kp4_overload`` (``overflow_header_cells_whole``)
       and ``ingress_kp4`` (``disable_mid_frame``).
   * - D-10
     - A frame that overflowed after admission ended as an abort, whose
       verdict has no counter, so it was counted in ``ADMIT`` and in no drop
       counter.
     - high
     - Every overflowed frame is counted in ``DROP_OVERFLOW`` at the port.
     - Unit test ``ingress_kp4_overload`` (``overflow_every_frame_counted``),
       unit test ``csr_pm_kp4`` (``counters_count_their_events``), and
       top-level tests ``top_kp4_rate_overload`` and ``top_kp4_burst_over``,
       in which every port's frames offered
       equal those delivered plus its drop counters.
   * - D-11
     - A MAC inside a frame with ``tvalid`` low when reset ended could not be
       told from one between frames, so the tail of the frame was taken as a
       new frame.
     - medium
     - A port leaves reset out of sync and discards beats as a frame tail
       until it accepts ``tlast`` or sees ``tvalid`` low for 16 cycles. The
       MAC must not hold ``tvalid`` low that long inside a frame.
     - Unit tests ``ingress_kp1`` and ``ingress_kp4``
       (``reset_inside_frame_tvalid_low``, ``enable_inside_frame_tvalid_low``,
       ``frame_boundary_through_hold``), and top-level tests ``top_resync``
       and ``top_kp4_resync``.
   * - D-12
     - The cells of a failed frame count as held from the cycle after its
       verdict, while its charge leaves ``charged_total`` two cycles later,
       so the cap was stricter in those cycles than the specification said.
     - low
     - The specification states the timing as the design has it.
     - Unit test ``admit_kp1`` (``cap_boundary``) covers the cap check, not
       these two cycles.
   * - D-13
     - Overrun drops were counted only in the global ``DROP_OVERRUN``, so
       they could not be charged to a port, and per-port loss accounting
       failed above line rate.
     - medium
     - Each overrun drop is also counted in ``DROP_OVERRUN`` of its port, in
       the same cycle as the global counter, which remains the total over
       the ports.
     - Unit tests ``qpctx_kp1`` and ``qpctx_kp4`` (``overrun_counted_by_port``),
       unit tests ``csr_pm_kp1`` and ``csr_pm_kp4``
       (``overrun_counted_by_port``, ``counters_count_their_events``), and
       top-level tests ``top_rate_overload`` and ``top_kp4_rate_overload``,
       in which every port's frames offered equal those delivered plus its
       drop counters.
   * - D-14
     - Started from X, ``host_tlast`` stayed unknown on both builds from reset
       until the first beat left, because the last bit of the host output
       register had no reset.
     - low
     - The last bit of the host output register is reset to 0. The data,
       keep and user bits keep no reset.
     - ``make xstart-netlist-kp1``, ``make xstart-netlist-kp4``, ``make
       xstart-rtl-x-kp1`` and ``make xstart-rtl-x-kp4``.
   * - D-15
     - Started from X, KP4 left ``qactive`` unknown from 4,099 cycles after
       reset. The RTL was not at fault. The four-port testbench left the MAC
       receive inputs floating until its port driver started at bring-up, and
       ``qactive`` follows ``mac_rx_tvalid`` without a register, so it was
       unknown once the QP memory clear no longer held it high.
     - low
     - The port driver of the testbench drives the MAC receive inputs idle
       from the start of the test.
     - ``make xstart-netlist-kp4`` and ``make xstart-rtl-x-kp4``.
   * - D-16
     - Started from X, the first rolled-back frame after reset (the ICRC
       failure of ``mixed_traffic``) waited on the link buffer of the bank
       named by the tail register of the rollback list, which has no reset.
       In the RTL that wait never ended, so the port stopped resolving frames
       (30 packets of KP4 and 1 of KP1 were never delivered). In silicon the
       first rollback would wait on a random bank. The KP4 netlist, which also
       had the floating inputs of D-15, stopped earlier, on ``cnp_tvalid`` at
       X eight cycles after its first frame began, and that run was not traced
       in the netlist.
     - medium
     - The rollback list and its splice are gone (F6). Every register of the
       rollback unit that decides whether it works is reset.
     - ``make gls-kp4``, ``make gls-rtl-x-kp1`` and ``make gls-rtl-x-kp4``.
   * - D-17
     - Started from X, the KP4 netlist sent a one-beat packet of 40 bytes
       soon after the host was released in ``mixed_traffic`` (cycle 7,027)
       with bit 95 of ``host_tuser`` unknown. Bytes 48 to 63 of
       ``host_tdata`` were unknown too, all of them null. A cell that ended
       before its top 16-byte segment took the missing segments from the
       ingress segment registers, which have no reset. The top one was never
       loaded, because the beat that fills it always closes the cell and goes
       straight to the cell queue. The check bits of those lanes were unknown,
       and so were the buffer's corrected and uncorrectable flags at cycle
       7,016. In silicon the stale lanes are encoded with their own check
       bits and the flags stay correct. KP1 cells are one beat and were not
       affected.
     - low
     - The segments of a cell past its closing beat are written as zero, and
       the top segment has no register.
     - ``make gls-kp4``. The Verilator runs start from known values and
       cannot show this fault.
   * - D-18
     - Detailed routing of both whole builds ended with over 6,000 router DRC
       violations, nearly all on M4 at the pins of the 128-word register
       files behind the 1R1W RAM wrapper, whose own M4 supply bars end beside
       about half of their pins. Wider channels in front of the pins did not
       help, so no layout could pass.
     - high
     - The wrapper tiles from the 64-word register file, which routed clean in
       a trial of its own (Implementation, Macro trials). The host output
       buffer, which used a tenth of its ten macros, is kept in gated flops.
     - ``lib_ram_1r1w_macro`` and ``lib_ram_1r1w_macro_wide``
       (``full_rate_against_dictionary``), ``qpctx_meet_kp4_macro``,
       ``ingress_kp4_queue``, ``csr_pm_kp1`` and ``csr_pm_kp4``
       (``test_kp_csr_pm_drop``), ``make pnr-kp1`` and ``make pnr-kp4``.
   * - D-19
     - The retiling was reviewed from the specification and the change only,
       through a read and a write of one QPN in one cycle, the forwarding
       between operations of one QP one to four cycles apart, a QP removed
       while its packets are buffered, the clear after reset with a reset
       inside it, reads that alternate between tile rows, and the output
       buffer full and empty under backpressure. No fault was found. The
       KP4 cell queues and drop counters use two tile rows for the first
       time, and their unit tests run the wrapper's behavioural model, so
       their row select is simulated only through the wrapper's own tests
       and the netlist.
     - low
     - None in the RTL. The wrapper's macro tests read and write across tile
       rows every cycle.
     - ``lib_ram_1r1w_macro``, ``lib_ram_1r1w_macro_wide``,
       ``qpctx_meet_kp4_macro`` and ``make gls-kp4``.
   * - D-20
     - KP1, lossless queue (0,3) with ``FLOOR`` 0, ``XOFF`` 4, ``XON`` 2,
       ``HEADROOM`` 100, in XOFF with 5 shared and 3 headroom cells. A counted
       release of 7 cells reaches the counters in cycle L, which then meet the
       condition for leaving, and a 1-cell frame of the queue is decided in
       L. The frame found the queue in XOFF and charged a headroom cell, while
       the leave was registered at the end of L. The queue was out of XOFF in
       L+1 and L+2 and in XOFF again from L+3, so a PFC frame with an XON was
       requested and then a new XOFF. The specification described this
       two-cycle exit as intended.
     - high
     - A queue does not leave XOFF in a cycle in which a header event of it
       is decided. The admission unit flags that queue from a register, so
       the decision itself does not feed the pause state. The specification
       (PFC generation) gives the new rule and drops the two-cycle exit.
     - Unit tests ``admit_xoff_kp1`` and ``admit_xoff_kp4``
       (``leave_around_charge`` at offsets -4 to +4,
       ``leave_waits_for_dropped_frame``, ``leave_random_traffic``),
       ``pfc_kp1`` and ``pfc_kp4`` (``leave_waits_for_decision``), the
       checker assertion ``a_no_leave_charge_in_flight``, the ``kp_pfc``
       proofs, and top-level tests ``top_pfc_toggle`` and
       ``top_pfc_toggle_kp4``, which failed at one offset on both builds
       before the fix.
   * - D-21
     - KP1, lossy queue 3 with 4 floor and 8 shared cells. Old set
       ``FLOOR`` 4, ``ALPHA`` 1, ``SHARED_POOL`` 40; new set ``FLOOR`` 10,
       ``ALPHA`` -2, ``SHARED_POOL`` 12. COMMIT copied every shadowed
       register in one cycle, but admission reads the shared pool a stage
       after the rest of the set. A 3-cell frame one stage ahead of the
       COMMIT was judged with the old floor and alpha and the new pool and
       dropped for the pool, which neither set does. The next frame of the
       queue took the new floor from the counters and the old one in its
       forwarded split. A COMMIT could so drop a lossless frame.
     - high
     - The active set is loaded in the cycle after the COMMIT write, the
       shared pool one cycle later again, and the floor kept with an
       operation for the next one's split is the one of the next cycle. Every
       header event is judged under one whole set, the new one from the
       event that enters the QP pipeline in the cycle ``s_axil_bvalid``
       rises (Interface, Registers, and Where requests meet).
     - Unit tests ``admit_kp1`` and ``admit_kp4`` (``commit_boundary``,
       ``commit_pool_early``), ``csr_pm_kp1`` and ``csr_pm_kp4``
       (``commit_atomic``), the checker assertions ``a_floor_set``,
       ``a_floor_next``, ``a_pool_stage`` and ``a_commit_quiet``, and
       top-level tests ``top_commit_meet`` and ``top_kp4_commit_meet``,
       which failed on both builds before the fix.
   * - D-22
     - Every clock gate had its test enable tied low inside its unit, so a
       scan shift could not clock the 51,910 register bits behind the 379
       gates of KP1 (80,147 behind 936 in KP4). A register behind a gate that
       is closed in the shift cycle keeps its value and breaks the chain.
     - high
     - A top input, ``scan_en``, drives the test enable of every clock gate,
       through every unit that holds one. Function-mode timing takes it as
       the constant 0. While it is high the registers behind the gates load
       every cycle and their contents are not kept, as the specification
       states (Ports, Test), so the block is reset after a scan test.
     - Top-level tests ``top_scan`` and ``top_kp4_scan``, and the power tests
       with it low.
   * - D-23
     - KP1, DRR priority 7 with a quantum of 2048 emptied with 1,547 bytes of
       credit left, and its quantum was then written 0. An emptied priority
       kept its credit until the next new round, and a quantum of 0 did not
       drop it, so two frames that reached the priority 32 and 46 cycles
       after the write were served (1,018 and 62 bytes).
     - medium
     - A positive deficit is reset in every cycle in which the priority's
       quantum is 0, and the quantum also gates the pick in the cycle the
       write lands, so a quantum of 0 never serves its priority (Interface,
       Scheduling and host output).
     - Unit tests ``sched_kp1`` and ``sched_kp4``
       (``zero_quantum_parks_priority``), the checker assertions
       ``a_zero_quantum_no_pick`` and ``a_zero_quantum_no_credit``, and
       top-level test ``top_carve_random``, which failed at seed 31 before
       the fix.

PFC reception
-------------

The plan of PFC reception was reviewed before its RTL by a reviewer who had the
requirements, the whole plan and this specification as built, and who worked
ordinary traffic, limits, errors, mode changes and the budgets. Each fault was
fixed in the plan before design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A pause time of 0xFFFF loaded as the time plus one into a 16-bit timer
       wraps to 0, so the priority is never paused. Restarting the port's
       shared quantum accumulator on every frame instead stalls the other
       seven timers while control frames arrive back to back, and a
       65,535-quantum pause then lasts about 86,000 quanta.
     - high
     - A timer counts one tick more than the time it was given, by skipping
       the first tick after a load. The accumulator is never restarted by a
       frame.
     - Top-level tests ``top_pfc_rx`` and ``top_kp4_pfc_rx``
       (``time_max``, ``time_one``, ``back_to_back_control``,
       ``events_beside_running_pause``), unit tests ``pfc_rx_kp1`` and
       ``pfc_rx_kp4`` (``max_time_both_default_rates``,
       ``small_times_default_rate``, ``reload_while_running``) and the
       ``kp_pfc_rx`` proof.
   * - P2
     - A valid PFC frame addressed to the port's own unicast MAC address was
       consumed without action, so the NIC kept sending into a congested
       partner.
     - medium
     - A frame to 01-80-C2-00-00-01 or to the port's own MAC address is acted
       on.
     - ``top_pfc_rx`` and ``top_kp4_pfc_rx`` (``destination_addresses``), and
       unit tests ``ingress_kp1_ctrl`` and ``ingress_kp4_ctrl``
       (``ctrl_frame_classes``).
   * - P3
     - With a port disabled for reconfiguration, the partner's refresh XOFF
       frames were dropped as frames of a disabled port, the timer ran out and
       ``tx_pause`` fell while the partner was still congested. In KP4 the
       decoder also sat behind the port's receive-enable gate.
     - high
     - Pause reception does not depend on ``CTRL.PORT_EN``. A control frame in
       sync that passes its checks is acted on, and the decoder and the event
       path are clocked whenever the MAC offers data.
     - ``top_pfc_rx_sys`` and ``top_kp4_pfc_rx_sys``
       (``disable_in_mid_pause_idle``, ``disable_in_mid_pause_busy``), unit
       tests ``ingress_kp1_ctrl`` and ``ingress_kp4_ctrl``
       (``ctrl_disabled_port``, ``ctrl_enable_mid_frame``), and the power tests
       with pause reception on.
   * - P4
     - A reset in mid-pause, for example after a fatal parity interrupt,
       cleared the timers and dropped ``tx_pause`` while the transmit side kept
       sending into a paused partner.
     - medium
     - The specification states that a reset clears the pause state and that
       the transmit scheduler must be reset with the block or hold its
       PFC-enabled priorities for one maximum pause time after it.
     - ``top_pfc_rx_sys`` and ``top_kp4_pfc_rx_sys``
       (``reset_in_mid_pause``), and unit tests ``pfc_rx_kp1`` and
       ``pfc_rx_kp4`` (``reset_mid_pause``).
   * - P5
     - After an accepted Q-Channel stop with no timer running, a new XOFF
       waited in the MAC with no bound while ``tx_pause`` stayed low.
     - medium
     - ``qactive`` rises from the frame's ``tvalid``, and the specification
       bounds the cycles from ``qreqn`` rising to ``tx_pause`` for a frame that
       waits at the MAC. A stop is denied while any pause timer runs.
     - ``top_pfc_rx_sys`` and ``top_kp4_pfc_rx_sys``
       (``qchannel_with_pause_timers``), which measured 6 cycles in KP1 and 9
       in KP4 against the bound of 16.

PFC reception RTL against the specification
--------------------------------------------

After the feature was built, its RTL (the ingress control decoder, the pause
timers, the register block's PFC parts and the top wiring) and its bound
checkers were read against this specification. The cases were worked through
the code, and the first two were also run on one port of the timers alone. In
each case the RTL was kept and the specification was corrected to state what
it does, because the RTL meets the requirement and the text was wrong or open.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P6
     - The first general form of the pause bounds under ``PFC_RX_RATE``
       writes counted the rate of cycle A + 1, which the timers never count.
       With R dropped to 1 in cycle A + 2 and raised again just before the end,
       a time of 1 in KP1 released 2 cycles after the stated bound, and up to
       3 in the worst case.
     - low
     - The low bound is taken from S(A + 1, c - 7), which the timers meet by
       construction and which gives the same cycles at one rate.
     - ``top_pfc_rx`` and ``top_kp4_pfc_rx`` (``rate_doubled_in_pause``,
       ``rate_quartered_in_pause``, ``rate_minimum_in_pause``,
       ``rate_back_to_reset_in_pause``, ``rate_per_port_in_pause``,
       ``rate_write_at_last_beat``, and the two-write case above as
       ``rate_two_writes_in_pause``) with the model's rate schedule, and the
       model's own tests of the sums.
   * - P7
     - A reload of a timer that was still running in cycle A but expired
       before the load reached it dropped ``tx_pause`` for 1 to 3 cycles,
       where the text promised no fall for a reload of a running timer.
     - low
     - No fall is promised only when the later frame's cycle A lies within the
       cycles in which the earlier pause must be high. Later than that, a short
       low gap is allowed.
     - ``top_pfc_rx`` and ``top_kp4_pfc_rx`` (``load_at_expiry``), unit tests
       ``pfc_rx_kp1`` and ``pfc_rx_kp4`` (``reload_while_running``).
   * - P8
     - The 16-cycle bound from ``qreqn`` to ``tx_pause`` holds only for a PFC
       frame that is the first the MAC offers after the stop, with back-to-back
       beats. A KP4 MAC that paces the beats, or a data frame queued ahead,
       breaks it.
     - low
     - The bound is stated for that case.
     - ``top_pfc_rx_sys`` and ``top_kp4_pfc_rx_sys``
       (``qchannel_with_pause_timers``, and ``qchannel_frame_behind_data``
       for a PFC frame queued behind a data frame through a stop, checked
       against the bound moved by the data frame's beats).
   * - P9
     - The stuck window did not hold for a ``TICK_DIV`` of 0, which ticks in
       every cycle, nor for a ``PFC_RX_LIMIT`` write during the pause.
     - low
     - A ``TICK_DIV`` of 0 counts as 1, the window holds with both values
       unchanged from the rise, and a limit already passed sets the bit at the
       next tick.
     - ``top_pfc_rx`` and ``top_kp4_pfc_rx`` (``stuck_watch``,
       ``stuck_watch_tick_and_limit``), ``top_pfc_rx_sys`` and
       ``top_kp4_pfc_rx_sys`` (``disable_in_mid_pause_idle``).
   * - P10
     - A stop request was denied in the cycle after the last timer stopped
       and in the cycles of a pause event with every time 0, where the text
       said a stop is accepted with no timer running.
     - low
     - Those denials are allowed.
     - ``top_pfc_rx_sys`` and ``top_kp4_pfc_rx_sys``
       (``qchannel_stop_denials``, stop requests swept over the end of the
       last timer and over a pause event with every time 0, and
       ``qchannel_with_pause_timers``).
   * - P11
     - With ``MAC_HI`` and ``MAC_LO`` at their reset value of zero, a PFC
       frame to 00-00-00-00-00-00 matched the port's own address and paused
       the NIC before software had set an address.
     - medium
     - The register block keeps a flag per port that the address is not
       zero, set from the written value at the edge that loads the address,
       so it is in force from the cycle ``s_axil_bvalid`` rises. The own
       address is matched only with the flag set, and such a frame is
       consumed and counted in ``CTRL_DISCARD``.
     - ``ingress_kp1_ctrl`` and ``ingress_kp4_ctrl``
       (``ctrl_zero_address``), ``csr_pm_kp1`` and ``csr_pm_kp4``
       (``mac_address_in_force``), ``top_pfc_rx`` and ``top_kp4_pfc_rx``
       (``own_address_zero``), checker assertions ``a_mac_set`` and
       ``a_own_address_set``, planted fault m45.

Queue-depth telemetry
=====================

The plan of queue-depth telemetry was reviewed before its RTL by a reviewer who
had the requirements, the whole plan and the interface and implementation
documents of the block as built, and who worked ordinary traffic, limits,
errors, mode changes and the budgets. Each fault was fixed in the plan before
design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A QP with a priority override is accounted in queue (0, 3) and
       scheduled from queue (0, 5). A dequeue depth sampled at the scheduler's
       pick can only select queue 5 and reads 0 while queue 3 holds 400 cells
       in XOFF.
     - high
     - The dequeue depth is sampled at the packet's first cell read, where
       its received priority is known, from a registered index. Both depths
       are of the accounting queue.
     - ``top_telem`` and ``top_kp4_telem`` (``override_to_idle_priority``),
       unit tests ``sched_depth_kp1`` and ``sched_depth_kp4``, planted fault
       m50.
   * - T2
     - Exact sample cycles cannot be checked from the ports. Dequeue
       lookahead of up to two frames moves a pick-time sample by up to 290
       cells, a non-IP frame's surplus may or may not have left at its pick,
       and a rollback of a failed jumbo may or may not precede a later
       frame's enqueue sample.
     - medium
     - The dequeue depth is taken at the first cell read, after every earlier
       packet of the queue is read, and a frame's surplus leaves before its
       first cell read. The specification states exact values only under
       stated conditions, and windows in port terms otherwise.
     - ``top_telem`` and ``top_kp4_telem`` (``fill_and_drain_exact``,
       ``one_cell_frames_and_prompt_pick``), ``top_telem_random`` and
       ``top_kp4_telem_random`` against the windows, unit test ``link_kp1``
       (``test_surplus_first_read``) and checker assertion
       ``a_surplus_before_read``.
   * - T3
     - A 32:1 by 15-bit multiplexer driven by the one-hot pick sits beside
       the worst KP4 path of the synthesis estimate and adds about 480 loads
       to the pick nets.
     - medium
     - The select comes from a register (T1), and the multiplexer and the
       subtraction have stages of their own.
     - ``make synth-kp1`` and ``make synth-kp4`` (the dequeue depth stage has
       1,702 ps and 1,675 ps of slack), and the layouts of both builds.
   * - T4
     - An idle queue receives one 66-cell frame. The enqueue depth is 0
       without its charge and the dequeue depth 66 with its cells, so every
       packet seems to grow the queue by its own size.
     - medium
     - Both depths exclude the packet's own cells. The dequeue depth
       subtracts the packet's stored cells, from its length.
     - ``top_telem`` and ``top_kp4_telem`` (``trailer_per_port_and_length``,
       lone packets give equal depths), ``fill_and_drain_exact``, planted
       fault m52.
   * - T5
     - Carrying the depths on a wider ``host_tuser`` changes a released port
       and stamps nothing into the packet, and the reason given (the ICRC
       would have to change) is wrong for bytes after the ICRC.
     - medium
     - A 4-byte trailer in place of the stripped FCS, enabled per port with
       a reset value of 0 (the behaviour of release 1.1), flagged on a
       ``tuser`` bit. ``host_tuser`` stays 96 bits.
     - ``top_telem`` and ``top_kp4_telem`` (``trailer_per_port_and_length``,
       ``enable_written_while_buffered``, ``reset_in_mid_traffic``), with
       every stamped frame parsed by scapy and its ICRC checked over the bytes
       before the trailer; ``top_rate_sweep_telem`` and
       ``top_kp4_rate_sweep_telem`` at line rate; unit tests ``sched_kp1`` and
       ``sched_kp4``; planted faults m53 and m54.
   * - T6
     - The cap keeps a queue at or below 16,128 cells, so 15-bit fields waste
       a bit each, and 15 more descriptor bits can push a descriptor bank past
       its present tiles.
     - low
     - 14-bit fields, saturating. The implementation notes give the built
       descriptor word and its tiles.
     - Unit tests ``sched_depth_kp1`` and ``sched_depth_kp4``
       (``depth_floor_and_saturation``). The saturation cannot be reached
       through the ports, because the cap stops a queue first.
       ``make synth-kp1`` and ``make synth-kp4`` give the descriptor banks four
       macros each (Implementation, Link memories).
   * - T7
     - The flop budget left out the output buffer, the formatter, the packets
       dequeued ahead and the admission stages after ECN (about 1,100 flops
       in KP4, not 480).
     - low
     - The resource table counts them, and every new flop is behind its
       stage's gate.
     - ``top_power_load_telem`` and ``top_kp4_power_load_telem`` (the power
       tests with the trailer on). The pointers, count and flags of every
       FIFO, the dequeue entry queue's among them, are clocked by a gate
       enabled by a push or a pop (unit test ``lib_fifo_d4``,
       ``idle_holds_state``).

READ response carving
=====================

The plan of READ response carving was reviewed before its RTL by three
reviewers working alone. Two had the requirements, the whole plan and the
interface of the block as built. The third had the plan's admission, PFC,
telemetry and carving sections and the interface's pool, check and release
rules. They covered ordinary traffic, limits, errors and mode changes, and the
budgets, and found no fault in the XOFF and XON rule or in the timing of the
carve check. Each fault was fixed in the plan before design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Pools sized to exactly 16,128 cells with the host stalled. The shared
       pool is full and port 0's carve holds 1,980 of 2,046 cells (16,061
       charged). The requester's last 66-cell response fits its carve, but
       its own two cells written before its decision are held, so the cap sees
       16,061 + 2 + 66 > 16,128 and drops it. A failed 145-cell frame waiting
       for rollback does the same. The headroom sizing rule of release 1.0
       has the same hole.
     - high
     - The interface states the largest held count H and the promises of the
       carve and of the headroom hold when the pools add up to at most
       16,128 - H.
     - ``top_carve`` and ``top_kp4_carve`` (``held_count_sizing``).
   * - C2
     - ``CARVE`` of 4,000 holds 3,900 cells during a host stall, and one
       commit sets ``CARVE`` to 0 and raises ``SHARED_POOL`` by 4,000. The
       carved cells drain slowly while frames fill the larger shared pool, so
       the cap is reached near 12,200 shared cells and every lossless frame is
       dropped for ``CAP`` before any headroom charge. The reverse move
       overcommits the same way.
     - medium
     - The interface gives the order of a move between pools: shrink one,
       wait until its usage register (``CARVE_USED`` or ``SHARED_USED``) is at
       or below the new size, then grow the other.
     - ``top_carve`` and ``top_kp4_carve`` (``pool_move``), both in that order
       and in one commit that breaks it.
   * - C3
     - A QP with a ``LIMIT`` of 64 receives one READ of 16 carved responses
       (1,042 cells). They raise its QP occupancy until their credits return,
       so the initiator's next 2-cell command and the ACK of the target's own
       WRITE on that QP are dropped for ``QPLIMIT``, or force-marked on a
       lossless priority.
     - medium
     - A carved frame is not charged to the QP occupancy. Its host metadata
       gives a charged cell count of 0, so the host returns no credit for it,
       and a failed carved frame sends no QP uncharge.
     - ``top_carve`` and ``top_kp4_carve`` (``qp_limit_with_carved_responses``),
       unit tests ``admit_kp1`` and ``admit_kp4``, planted faults m59 and m62.
   * - C4
     - ``FLOOR`` 4, floor_used 0, the shared pool full. Carved response A (3
       cells) is decided in cycle t and WRITE B (3 cells) of the same queue in
       t + 1. B's forwarded candidate was built as if A had charged its floor,
       so B sees one free floor cell and is dropped for ``POOL``. The early
       copy of the shared total, the headroom candidate and the PFC enqueue
       test take the same wrong forward, and the shared total leaks.
     - medium
     - Every existing forward and the early copy of the shared total are taken
       only from a decision that was admitted and not carved. A carved
       decision forwards the carve counters and the charged total only.
     - ``top_carve`` and ``top_kp4_carve`` (``back_to_back``,
       ``carved_back_to_back``), unit tests
       ``admit_kp1`` and ``admit_kp4`` with the counter assertions of the
       admission checker in every cycle, planted faults m56 and m57.
   * - C5
     - A 66-cell carved response fails its ICRC. The block returns a failed
       frame's whole charge as a counted release on the port that also
       carries the surplus, so without the bit it is split headroom, shared,
       floor. The carve keeps 66 cells for good, and when the queue's other
       cells are read out the floor count wraps and the queue never reaches
       XON.
     - medium
     - The carved bit goes on the cell release tag and on the counted release
       that returns a surplus or a failed frame's charge.
     - ``top_carve`` and ``top_kp4_carve`` (``carved_failures``,
       ``icrc_failure_of_carved_jumbo``), unit tests ``link_kp1`` and
       ``link_kp4``, planted faults m58, m60, m61 and m63.
   * - C6
     - PFC reads the same maintained occupancy as ECN and the trailer. Adding
       the carve to it moves PFC onto the whole occupancy, and a four-term sum
       or a subtraction ahead of the ECN multipliers would lengthen an
       admission path that met timing.
     - low
     - The present maintained occupancy stays the PFC view, and a second
       maintained counter per queue holds the whole occupancy for ECN and the
       trailer.
     - ``top_carve`` and ``top_kp4_carve`` (``pfc_view_carved_xoff_xon``),
       unit tests ``admit_xoff_kp1`` and ``admit_xoff_kp4``, ``make synth-kp1``
       and ``make synth-kp4`` with the worst admission path reported.

Points taken into the plan without a row: the descriptor word with its parity
grows to 125 bits and stays within its four 39-bit tiles, a carve miss is
counted only while ``CARVE`` is not zero, only RC READ responses are carved,
storm drop mode is an exception to the carve's promise, and the interface
tells a requester how duplicate responses to a retried READ take carve space.

Carving RTL and the write bank choice
=====================================

After READ response carving was built, its RTL was read again against the
specification, and the paths that set the verdict of ``make synth`` were
taken apart. Each row gives what was found, the change and the test or run
that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The write bank choice started from each bank's sleep register and the
       free lists' head counts, through the choice to the room flag of a free
       list. Synthesis of KP1 measured that endpoint between -161 ps and
       350 ps with fan-out wires as unrelated RTL changed, and -7 ps on the
       carving RTL.
     - medium
     - The choice reads the next cycle's awake flags, registered from the
       next sleep state and the sleep history that spans the wake time, and
       free-list flags registered from each list's next state. A bank that
       is asleep or waking is never a candidate, because its awake register
       is low in every such cycle.
     - ``make synth-kp1`` and ``make synth-kp4``; top-level tests
       ``top_bank_sleep`` and ``top_kp4_bank_sleep`` (the burst into seven
       sleeping banks), with their telemetry and carve variants; unit tests
       ``buf_kp1``, ``buf_kp4``, ``link_kp1``, ``link_kp4``; checker
       assertions ``a_write_awake_view``, ``a_avail_next`` and
       ``a_free_flag`` beside the assertion that every write goes to an
       awake bank.
   * - R2
     - With R1 in place, synthesis of KP1 measured the carve hit 46 ps short
       with fan-out wires: the cell count added to the port's carve count,
       compared with ``CARVE``, and the hit led into the select of the
       shared total.
     - medium
     - The room left in the carve is registered in stage 1 for both
       candidates of the port's count, so stage 2 only compares the cell
       count with it.
     - ``make synth-kp1`` and ``make synth-kp4``; unit tests ``admit_kp1``
       and ``admit_kp4`` (the carve cases) with the checker assertion
       ``a_carve_fits``; planted faults m55 to m57.
   * - R3
     - Each admission queue kept a carve count that only the checker read.
     - low
     - The register is gone. The checker takes a queue's carve count as its
       whole occupancy less its pool occupancy and holds it against a shadow
       of carve charges less carved releases (``a_carve_shadow``).
     - Unit tests ``admit_kp1`` and ``admit_kp4``, ``qpctx_kp1`` and
       ``ecn_kp1`` (the admission bench reads the carve count the same way).
   * - R4
     - The carve register width was declared in the register block alone,
       and the descriptor RAM's default word width was a literal.
     - low
     - ``KP_CARVE_W`` sits with the other widths in ``kp_params.vh``, and the
       default word width is the cell index width plus the descriptor width.
     - ``make lint``, unit tests ``csr_pm_kp1`` and ``link_kp1``.
   * - R5
     - The formatter's three hold-stage flags and the queue, count and carved
       bit of the link's counted release were clocked on the free clock,
       against the rule of T7.
     - low
     - The hold flags sit behind a gate that opens on a load or a flush, and
       the release fields behind a gate that opens on a new release. The
       clock-gate tables were written again.
     - The power and bank sleep tests; unit tests ``sched_kp1``, ``sched_kp4``,
       ``link_kp1`` (checker assertion ``a_release_follows_add`` now also
       holds the queue and carved bit); planted fault m61.
   * - R6
     - The random carving test sent a READ response only where the carve
       check could have one outcome and saw no pool or cap drop, so a
       response beside a full shared pool, a carve overrun into the QP limit
       and pool check, and the cap were never met at random.
     - medium
     - Phases with the host stopped behind a filler: a port's SENDs and
       WRITEs exhaust a shared pool lowered by COMMIT while READ responses
       fit their carve, READ responses overrun the carve, and every port
       fills the buffer to the cap. Outcomes that the ports cannot fix are
       taken from the host and the drop counters and checked against the
       model's bounds.
     - ``top_carve_random`` and ``top_kp4_carve_random``, run once against
       a planted fault in a copy (the carve compare made strict), where KP1
       failed with 109 check failures, the first at cycle 24,741, before any
       failure of the copy without the fault, which D-23 still held then.
       The new phases found D-23.
   * - R7
     - No test placed a COMMIT that changes ``CARVE`` in the cycle a carved
       decision is in the admission pipeline.
     - low
     - None needed in the RTL. A case sweeps the COMMIT over a train of
       one-cell READ responses that raises, lowers and clears ``CARVE`` with
       ``SHARED_POOL`` changed in the same commit, so a decision under a
       mixed set shows.
     - ``top_commit_meet`` and ``top_kp4_commit_meet``
       (``commit_moves_carve_among_read_responses``).
   * - R8
     - The partner environment's staged lossless model released cells by
       count, so carved packets were kept out of its bounds by a subclass in
       the environment.
     - low
     - The staged model keeps a carved and an ordinary track per queue and
       releases a carved packet from the carve by its bit, never from the
       pools or the XOFF state.
     - pytest cases in ``dv/model/tests/test_lossless.py``;
       ``top_pfc_partner_carve`` and ``top_pfc_partner_kp4_carve``.

Faults found at the ports and in the constraints
================================================

The block was later tested at its ports against the specification, and the
constraints were read against the requirements. Each row gives the failing
case, the change and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Frames failing their checks at a beat every cycle (KP1: 600 two-beat
       frames with an FCS error; both builds: one-cell frames with every
       third failing its FCS or ICRC). Header events took every cycle that
       was not reserved, so rollbacks left the QP pipeline more slowly than
       failing frames caused them. The uncharge queue filled, the link's
       resolution, which must take a packet in every cycle at these rates,
       stalled, and a port's pending-packet FIFO was written while full. A
       record was lost, later packets carried another frame's metadata, a
       failed frame was delivered and cells stayed held. In KP4 a chain
       waiting for its splice stalled resolution as well.
     - high
     - While a rollback waits, rollbacks and header events take turns in
       the QP pipeline, and the held-back header events are dropped as
       overrun when the header queue is full. The uncharge queue holds 8
       entries, and the admission's mark and decision queues 32 and 8. The
       specification's QP context states the turn rule. The link's part is
       mended as F6.
     - ``top_fail_burst`` and ``top_kp4_fail_burst`` (both inputs and a
       seeded random mix), checker assertion ``a_resolve_never_waits``,
       unit tests ``qpctx_kp1`` and ``qpctx_kp4``, planted faults m67 and
       m68.
   * - F2
     - A lossless queue with ``FLOOR`` and ``XON`` at their reset value of 0
       entered XOFF and never left it, because its occupancy could never be
       below 0. XOFF refreshed for good and ``qactive`` stayed high.
     - high
     - A queue whose occupancy is zero counts as below its XON level. The
       proof harness of ``kp_pfc`` and the model follow the rule.
     - ``top_xon_floor_zero``, ``top_kp4_xon_floor_zero``, unit case
       ``xon_with_zero_thresholds``, the ``kp_pfc`` proofs, planted fault
       m69.
   * - F3
     - The Q-Channel drove ``qacceptn`` high in reset and left reset in run,
       so a device reset while stopped reported run and then denied the
       still-low ``qreqn``.
     - medium
     - The Q-Channel state resets to stopped and the ``qreqn`` synchronizer
       to 0, so ``qacceptn`` and ``qdeny`` are low in reset. The register
       port and the credit return accept from cycle 5 after ``rst_n`` rises.
     - ``top_qchannel_reset``, ``top_kp4_qchannel_reset``, unit cases
       ``q_channel_reset_run`` and ``q_channel_reset_stopped``, checker
       assertion ``a_reset_stopped``, planted fault m70.
   * - F4
     - The checker assertion ``a_no_overflow`` stopped the simulation at a
       cell queue overflow, which the specification handles, unless a
       test-only define removed it.
     - low
     - The assertion is replaced by checks of the specified handling (room
       of a first and a later cell, one overflow event a frame, the rest of
       the frame discarded, the abort cell queued at the first free entry)
       and a cover point, and the define is gone.
     - ``top_kp4_burst_over`` (case ``roce_beyond_tolerance``),
       ``top_kp4_rate_overload``, the ingress unit tests.
   * - F5
     - Every output had a minimum delay of +50 ps, which lets an output
       change 50 ps before the neighbour's edge, so the outputs' hold check
       was vacuous. No port had a driver or a load.
     - medium
     - Outputs have a minimum delay of -50 ps, a hold requirement of 50 ps
       at the neighbour, inputs are driven by an x2 buffer and outputs drive
       4 fF.
     - ``make pnr-kp1`` and ``make pnr-kp4`` (Implementation, Layout).
   * - F6
     - A long failing frame followed by one-cell frames at a beat every
       cycle, nine in ten failing, with banks 2 to 7 asleep. Resolution
       took a rolled-back packet only while the queue in front of the
       splice had room. A splice waits while the rollback reads the links
       of a long chain and the list's tail bank has a full link write
       buffer, so the queue filled, resolution stalled, a port's
       pending-packet FIFO was written while full and packets reached the
       host with another frame's metadata.
     - high
     - Every written cell is also logged by port, and every resolved packet
       that wrote cells becomes a job for the rollback unit, which frees a
       rolled-back packet's cells from the log at one a cycle. Resolution
       no longer waits for the rollback, and the rollback neither reads
       the links nor splices a list.
     - ``top_fail_long`` and ``top_kp4_fail_long``, checker assertions
       ``a_resolve_never_waits``, ``a_log_room`` and ``a_job_room``, unit
       tests ``link_kp1`` and ``link_kp4``, the ``kp_link`` proofs.
   * - F7
     - Failing frames while the host reads a backlog, at line rate and at a
       beat every cycle. The rollback read each cell's link before freeing
       it, and the walker's reads and full link write buffers took the
       link RAM first, so it freed fewer cells a cycle than failing frames
       brought. The held count reached 500 to 650 cells at line rate in
       KP1 and over 2,000 at a beat every cycle, above H.
     - high
     - The rollback frees from the log (F6), one cell in every cycle in
       which it has one. The free lists spill two rows to their RAM in one
       word, so they take the host's return and the rollback's free into
       one bank in every cycle and the rollback never waits for room.
     - ``top_held_bound`` and ``top_kp4_held_bound`` (parts ``line_rate``
       and ``beat_rate``), the free-list proof of ``kp_link``.
