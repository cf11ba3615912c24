from kpmodel import packets, qp_data, regs
from kpmodel.lossless import StagedModel, XoffTiming

PRIO = 3
XOFF = 20
XON = 10


def lossless_model():
    model = StagedModel(1)
    model.write(regs.SHARED_POOL, 1000)
    model.write(regs.DRR_QUANTUM + 4 * PRIO, 2048)
    model.write(regs.port_reg(0, regs.P_CFG), (1 << (8 + PRIO)) | (PRIO << 1))
    model.write(regs.port_reg(0, regs.P_HEADROOM), 200)
    model.write(regs.queue_reg(0, PRIO, regs.Q_XOFF), XOFF)
    model.write(regs.queue_reg(0, PRIO, regs.Q_XON), XON)
    model.write(regs.COMMIT, 1)
    model.write(regs.CTRL, 0x101)
    return model


def arrive(model, cycle, cells, earliest, deadline):
    model.cycle = cycle
    outcome = model.receive(0, packets.with_fcs(packets.udp_sized(64 * cells - 4)), cycle=cycle)
    assert outcome.forwarded and outcome.meta.aprio == PRIO and outcome.meta.cells == cells
    model.admission_window(model.last_charge, earliest, deadline)
    return outcome


def settle(model, cycle):
    model.cycle = cycle
    model.settle_charges(cycle)


def test_charge_waits_for_window():
    model = lossless_model()
    arrive(model, 0, 25, 8, 30)
    assert model.queues[PRIO].xoff
    settle(model, 29)
    assert not model.known_xoff(0, PRIO) and model.certain[PRIO].occupancy == 0
    settle(model, 30)
    assert model.known_xoff(0, PRIO) and model.xoff_since(0, PRIO) == 30


def test_exit_while_frame_waits():
    # the queue leaves XOFF before the late frame is charged, so that frame goes to the shared pool
    model = lossless_model()
    arrive(model, 0, 25, 8, 30)
    settle(model, 30)
    arrive(model, 40, 10, 48, 70)
    assert model.queues[PRIO].hdrm_used == 10
    model.cycle = 50
    model.frame_readable(0, PRIO, PRIO, 25)
    assert model.queues[PRIO].xoff and model.queues[PRIO].occupancy == 19
    assert not model.known_xoff(0, PRIO)
    settle(model, 70)
    certain = model.certain[PRIO]
    assert not model.known_xoff(0, PRIO)
    assert (certain.occupancy, certain.hdrm_used) == (19, 0)


def test_headroom_when_xoff_covers_window():
    model = lossless_model()
    arrive(model, 0, 25, 8, 30)
    settle(model, 30)
    arrive(model, 40, 10, 48, 70)
    settle(model, 70)
    certain = model.certain[PRIO]
    assert model.known_xoff(0, PRIO)
    assert (certain.occupancy, certain.hdrm_used) == (35, 10)
    model.cycle = 80
    model.frame_readable(0, PRIO, PRIO, 25)
    assert model.known_xoff(0, PRIO) and certain.hdrm_used == 0


def test_release_before_charge():
    model = lossless_model()
    arrive(model, 0, 2, 4, 30)
    model.cycle = 5
    model.frame_readable(0, PRIO, PRIO, 2)
    assert model.queues[PRIO].occupancy == 0
    settle(model, 30)
    assert model.certain[PRIO].occupancy == 0 and model.debt[PRIO] == 0


def test_reentry_needs_a_crossing_charge():
    # the queue leaves with at most FLOOR + XON - 1 cells, so only a charge above XOFF - XON + 1 crosses again
    model = lossless_model()
    assert not model.reentry_by_charge(0, PRIO, XOFF - XON + 1)
    assert model.reentry_by_charge(0, PRIO, XOFF - XON + 2)


def test_reentry_when_shared_check_may_fail():
    model = lossless_model()
    model.write(regs.SHARED_POOL, 12)
    model.write(regs.COMMIT, 1)
    assert not model.reentry_by_charge(0, PRIO, 4)
    arrive(model, 0, 5, 8, 30)
    assert model.reentry_by_charge(0, PRIO, 4)


def drain_with_probe(decide_at, cells=5, decision_cycles=None):
    # in XOFF with 14 cells and no headroom, one cell read a cycle: the counters meet the leave in cycle 4
    timing = XoffTiming(0, XOFF, XON, occupancy=14, xoff_state=True)
    held = []
    for cycle in range(40):
        decision = cells if cycle == decide_at else None
        if decision_cycles and cycle in decision_cycles:
            decision = 0
        if timing.step(decision, releases=1 if timing.occupancy else 0) and cycle > 4:
            held.append(cycle)
    return timing, held


def test_exit_one_cycle_after_the_counters():
    timing, held = drain_with_probe(None)
    assert timing.history[:7] == [True] * 5 + [False] * 2
    assert not held


def test_probe_around_the_exit_never_toggles():
    # a frame decided up to the cycle the counters meet the leave holds XOFF, a later one finds it out
    outcomes = []
    for decide_at in range(10):
        timing, held = drain_with_probe(decide_at)
        assert not timing.toggled(), decide_at
        outcomes.append(bool(held))
    assert outcomes == [True] * 5 + [False] * 5


def test_headroom_probe_holds_until_released():
    timing, held = drain_with_probe(4)
    assert timing.history[5:11] == [True] * 6
    assert held[-1] == held[0] + len(held) - 1 and timing.history[held[-1] + 1] is False


def test_dropped_frame_holds_the_leave_one_cycle():
    timing, _ = drain_with_probe(None, decision_cycles={4})
    assert timing.history[:7] == [True] * 6 + [False]


def test_entry_and_leave_in_one_cycle_stay_in_xoff():
    # the headroom charge of cycle 0 is released in cycle 2, and its entry falls on the leave in cycle 3
    timing = XoffTiming(0, XOFF, XON, occupancy=5, xoff_state=True)
    timing.step(2)
    timing.step(None)
    timing.step(None, releases=2)
    assert timing.occupancy == 5 and not timing.hdrm_used
    for _ in range(3):
        timing.step(None)
    assert timing.history == [True] * 4 + [False] * 2


QPN = 0x2001


def carve_model(carve):
    model = lossless_model()
    model.write(regs.port_reg(0, regs.P_CARVE), carve)
    model.write(regs.COMMIT, 1)
    model.write(regs.QP_INDEX, QPN & 0xFFF)
    data = qp_data(QPN)
    model.write(regs.QP_DATA_LO, data & 0xFFFFFFFF)
    model.write(regs.QP_DATA_HI, data >> 32)
    model.write(regs.QP_CMD, regs.QP_CMD_WRITE)
    return model


def roce_arrive(model, cells, opcode=packets.OP_RC_READ_ONLY, bad_icrc=False):
    frame = packets.roce_sized(QPN, 64 * cells - 4, opcode=opcode, tags=[(0x8100, PRIO, 10)], bad_icrc=bad_icrc)
    outcome = model.receive(0, packets.with_fcs(frame))
    assert outcome.admitted and outcome.charge == cells and outcome.meta.aprio == PRIO
    return outcome


def test_carved_charge_stays_out_of_pfc():
    model = carve_model(100)
    outcome = roce_arrive(model, 30)
    queue = model.queues[PRIO]
    assert outcome.carved and model.last_charge is None and not model.pending_charges
    assert (queue.pfc_occupancy, queue.occupancy, queue.carve_used) == (0, 30, 30)
    assert not queue.xoff and model.high[PRIO].occupancy == 0 and model.carve_high[0] == 30

    # an ordinary charge above XOFF still enters it, with the carved cells left out of the bounds
    outcome = roce_arrive(model, XOFF + 1, opcode=packets.OP_RC_SEND_ONLY)
    assert not outcome.carved and queue.xoff and model.high[PRIO].xoff
    assert model.high[PRIO].occupancy == XOFF + 1 and model.last_charge.cells == XOFF + 1


def test_carved_read_releases_carve():
    # the carved cells are read first, and by count they would take the queue below XON
    model = carve_model(100)
    roce_arrive(model, 25, opcode=packets.OP_RC_SEND_ONLY)
    carved = roce_arrive(model, 10)
    queue = model.queues[PRIO]
    assert queue.xoff and model.charged_total == 35
    model.frame_readable(0, PRIO, PRIO, carved.cells_used, carved=True)
    assert (queue.pfc_occupancy, queue.carve_used, model.carve_port_used[0]) == (25, 0, 0)
    assert queue.xoff and model.charged_total == 25 and model.shared_total == 25
    assert model.carve_high[0] == 10 and model.high[PRIO].occupancy == 25

    # the host's take leaves the carve's high bound and not the queue's
    model.set_head((PRIO, 10, True))
    model.cell_taken(0, PRIO, 10, carved=True)
    model.set_head(None)
    assert model.carve_high[0] == 0 and model.high[PRIO].occupancy == 25 and model.high[PRIO].xoff


def test_carved_head_limits_other_reads():
    model = carve_model(100)
    carved = roce_arrive(model, 12)
    model.frame_readable(0, PRIO, PRIO, carved.cells_used, carved=True)
    model.set_head((PRIO, 12, True))
    ordinary = roce_arrive(model, 25, opcode=packets.OP_RC_SEND_ONLY)
    model.frame_readable(0, PRIO, PRIO, ordinary.cells_used)
    queue = model.queues[PRIO]
    assert queue.pfc_occupancy == 25 - 4 and queue.carve_used == 0

    model.cell_taken(0, PRIO, 12, carved=True)
    model.set_head(None)
    assert queue.pfc_occupancy == 25 - 16 and model.tracks[(PRIO, False)].early == 16
    assert model.tracks[(PRIO, True)].taken == 12


def test_carve_decision_between_bounds():
    # released early and not yet taken, the first response leaves the second's carve check undetermined
    model = carve_model(20)
    first = roce_arrive(model, 15)
    model.frame_readable(0, PRIO, PRIO, first.cells_used, carved=True)
    assert model.carve_port_used[0] == 0 and model.carve_high[0] == 15
    model.cycle = 7
    second = roce_arrive(model, 10)
    assert second.carved and model.carve_undecided == [(0, 7, 0, 15, 10)]

    model.cell_taken(0, PRIO, 15, carved=True)
    model.frame_readable(0, PRIO, PRIO, second.cells_used, carved=True)
    model.cell_taken(0, PRIO, 10, carved=True)
    assert roce_arrive(model, 10).carved and len(model.carve_undecided) == 1


def test_carved_rollback_leaves_both_bounds():
    model = carve_model(100)
    outcome = roce_arrive(model, 10, bad_icrc=True)
    assert outcome.carved and not outcome.forwarded
    assert model.carve_port_used[0] == 0 and model.carve_high[0] == 0 and model.charged_total == 0


def test_parked_carved_packet_waits_for_quantum():
    model = carve_model(100)
    model.write(regs.DRR_QUANTUM + 4 * PRIO, 0)
    carved = roce_arrive(model, 10)
    model.frame_readable(0, PRIO, PRIO, carved.cells_used, carved=True)
    assert model.carve_port_used[0] == 10
    model.write(regs.DRR_QUANTUM + 4 * PRIO, 2048)
    assert model.carve_port_used[0] == 0 and model.carve_high[0] == 10


def test_drop_mode_ends_with_carved_cells_left():
    model = carve_model(100)
    ordinary = roce_arrive(model, XOFF + 1, opcode=packets.OP_RC_SEND_ONLY)
    roce_arrive(model, 10)
    model.enter_drop_mode(0, PRIO)
    model.frame_readable(0, PRIO, PRIO, ordinary.cells_used)
    model.cell_taken(0, PRIO, XOFF + 1)
    queue = model.queues[PRIO]
    assert not queue.drop_mode and queue.carve_used == 10


def test_empty_queue_leaves_with_zero_xon():
    model = lossless_model()
    model.write(regs.queue_reg(0, PRIO, regs.Q_XON), 0)
    model.write(regs.COMMIT, 1)
    arrive(model, 0, 25, 8, 30)
    settle(model, 30)
    assert model.known_xoff(0, PRIO)
    model.cycle = 40
    model.frame_readable(0, PRIO, PRIO, 25)
    model.cell_taken(0, PRIO, 24)
    assert model.high[PRIO].xoff
    model.cell_taken(0, PRIO, 1)
    assert not model.high[PRIO].xoff
    assert not model.queues[PRIO].xoff and not model.known_xoff(0, PRIO)


def test_timing_leaves_when_empty():
    timing = XoffTiming(0, XOFF, 0, occupancy=1, xoff_state=True)
    assert timing.step(releases=1) and not timing.step()
