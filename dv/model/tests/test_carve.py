import pytest

from kpmodel import KpModel, packets, qp_data, regs
from kpmodel.model import ceil_div

QPN = 0x2001
OTHER_QPN = 0x2002
READ_OPCODES = (packets.OP_RC_READ_FIRST, packets.OP_RC_READ_MIDDLE, packets.OP_RC_READ_LAST,
                packets.OP_RC_READ_ONLY)


def install(model, qpn, **fields):
    model.write(regs.QP_INDEX, qpn & 0xFFF)
    data = qp_data(qpn, **fields)
    model.write(regs.QP_DATA_LO, data & 0xFFFFFFFF)
    model.write(regs.QP_DATA_HI, data >> 32)
    model.write(regs.QP_CMD, regs.QP_CMD_WRITE)


def carve_model(carve=100, shared=1000, ports=1, commit=True):
    model = KpModel(ports)
    model.write(regs.SHARED_POOL, shared)
    for port in range(ports):
        model.write(regs.port_reg(port, regs.P_CARVE), carve + port)
        for prio in range(8):
            model.write(regs.queue_reg(port, prio, regs.Q_ALPHA), 3)
    if commit:
        model.write(regs.COMMIT, 1)
    install(model, QPN)
    install(model, OTHER_QPN)
    model.write(regs.CTRL, 0x100 | ((1 << ports) - 1))
    return model


def response(length=1000, opcode=packets.OP_RC_READ_ONLY, qpn=QPN, **fields):
    return packets.with_fcs(packets.roce_sized(qpn, length, opcode=opcode, **fields))


def send(length=1000, qpn=OTHER_QPN, **fields):
    return packets.with_fcs(packets.roce_sized(qpn, length, **fields))


def cells_of(length):
    return ceil_div(length + 4, 64)


@pytest.mark.parametrize("opcode", READ_OPCODES)
def test_read_responses_carved(opcode):
    model = carve_model()
    out = model.receive(0, response(1000, opcode))
    cells = cells_of(1000)
    assert out.forwarded and out.carved and out.charge == cells
    assert out.meta.cells == 0 and out.meta.carved and out.meta.opcode == opcode
    queue = model.queues[0]
    assert queue.carve_used == cells and model.carve_port_used[0] == cells and model.charged_total == cells
    assert queue.pfc_occupancy == 0 and queue.occupancy == cells and model.shared_total == 0
    assert model.qp(QPN).occ == 0
    stats = model.port_stats[0]
    assert stats["ADMIT"] == 1 and stats["CARVE_ADMIT"] == 1 and stats["CARVE_MISS"] == 0

    model.delivered(out.meta, out.cells_used)
    assert queue.carve_used == 0 and model.carve_port_used[0] == 0 and model.charged_total == 0


@pytest.mark.parametrize("opcode", (packets.OP_RC_SEND_ONLY, packets.OP_RC_WRITE_ONLY, packets.OP_RC_READ_REQUEST,
                                    packets.OP_RC_ACK, 0x8D, 0x50))
def test_other_opcodes_not_carved(opcode):
    model = carve_model()
    out = model.receive(0, response(500, opcode))
    assert out.forwarded and not out.carved and out.meta.cells == cells_of(500)
    assert model.carve_port_used[0] == 0 and model.qp(QPN).occ == cells_of(500)
    assert model.port_stats[0]["CARVE_ADMIT"] == 0 and model.port_stats[0]["CARVE_MISS"] == 0


def test_not_roce_never_carved():
    model = carve_model()
    frame = bytearray(packets.roce_sized(QPN, 500, opcode=packets.OP_RC_READ_ONLY))
    # UDP destination port 4792
    frame[14 + 20 + 3] ^= 0x0F
    out = model.receive(0, packets.with_fcs(bytes(frame)))
    assert not out.carved and model.carve_port_used[0] == 0


def test_carve_is_shadowed():
    model = carve_model(commit=False)
    out = model.receive(0, response())
    assert not out.carved and model.port_stats[0]["CARVE_MISS"] == 0
    assert model.regs[regs.port_reg(0, regs.P_CARVE)] == 100
    model.write(regs.COMMIT, 1)
    assert model.receive(0, response()).carved


def test_carve_full_then_miss():
    model = carve_model(carve=2 * cells_of(1000) + 1)
    outs = [model.receive(0, response(1000, psn=index)) for index in range(3)]
    assert [out.carved for out in outs] == [True, True, False]
    assert outs[2].forwarded and outs[2].meta.cells == cells_of(1000)
    assert model.qp(QPN).occ == cells_of(1000)
    assert model.shared_total == cells_of(1000)
    stats = model.port_stats[0]
    assert stats["CARVE_ADMIT"] == 2 and stats["CARVE_MISS"] == 1 and stats["ADMIT"] == 3

    # exactly the cells left fit
    small = model.receive(0, response(60))
    assert small.carved and model.carve_port_used[0] == model.port_cfg(0, regs.P_CARVE)


def test_miss_counted_only_with_carve():
    model = carve_model(carve=0)
    out = model.receive(0, response())
    assert out.forwarded and not out.carved
    assert model.port_stats[0]["CARVE_MISS"] == 0 and model.port_stats[0]["CARVE_ADMIT"] == 0


def test_miss_takes_ordinary_checks():
    model = carve_model(carve=4, shared=0)
    out = model.receive(0, response(1000))
    assert not out.admitted and out.reason == "POOL"
    assert model.port_stats[0]["CARVE_MISS"] == 1 and model.drop_stats[0]["POOL"] == 1


def test_earlier_checks_come_first():
    model = carve_model()
    out = model.receive(0, response(qpn=0x7001))
    assert out.reason == "unknown_qp"
    model.queues[0].drop_mode = True
    assert model.receive(0, response()).reason == "DROPMODE"
    model.queues[0].drop_mode = False
    model.charged_total = 16384 - 256
    assert model.receive(0, response()).reason == "CAP"
    assert model.port_stats[0]["CARVE_MISS"] == 0 and model.port_stats[0]["CARVE_ADMIT"] == 0


def test_qp_limit_skipped():
    model = carve_model()
    install(model, QPN, limit=4)
    for index in range(3):
        out = model.receive(0, response(1000, psn=index, ecn=1))
        assert out.carved and not out.meta.mark
    assert model.port_stats[0]["QP_LIMIT_MARK"] == 0 and model.drop_stats[0]["QPLIMIT"] == 0
    assert model.qp(QPN).occ == 0

    # a SEND of the same QP still meets its limit, with the carved cells left out of the QP occupancy
    assert model.receive(0, send(200, qpn=QPN)).forwarded
    assert model.receive(0, send(200, qpn=QPN)).reason == "QPLIMIT"


def test_ecn_on_whole_occupancy():
    model = carve_model()
    model.write(regs.queue_reg(0, 0, regs.Q_ECN_MIN), 10)
    model.write(regs.queue_reg(0, 0, regs.Q_ECN_MAX), 10)
    model.write(regs.COMMIT, 1)
    first = model.receive(0, response(1000, ecn=2))
    assert first.carved and not first.meta.mark
    second = model.receive(0, send(200, ecn=2))
    assert second.enq_depth == cells_of(1000) and second.meta.mark
    third = model.receive(0, response(200, ecn=2, psn=1))
    assert third.carved and third.meta.mark and third.cnp
    assert model.cnp_requests[-1] == (QPN, 0)


def test_pfc_view_leaves_carve_out():
    transitions = []
    model = carve_model(carve=200)
    model.pfc_listener = lambda port, prio, state: transitions.append((prio, state))
    model.write(regs.port_reg(0, regs.P_CFG), 1 << 8)
    model.write(regs.queue_reg(0, 0, regs.Q_FLOOR), 4)
    model.write(regs.queue_reg(0, 0, regs.Q_XOFF), 20)
    model.write(regs.queue_reg(0, 0, regs.Q_XON), 10)
    model.write(regs.port_reg(0, regs.P_HEADROOM), 200)
    model.write(regs.COMMIT, 1)

    # 16 cells in the floor and shared pool, 64 carved: over FLOOR + XOFF only if the carve counted
    plain = model.receive(0, send(1000))
    carved = [model.receive(0, response(1000, psn=index)) for index in range(4)]
    queue = model.queues[0]
    assert all(out.carved for out in carved)
    assert queue.pfc_occupancy == 16 and queue.occupancy == 80 and not queue.xoff and transitions == []

    # into XOFF by an ordinary charge, and a carved release brings no XON
    more = model.receive(0, send(1000, psn=1))
    assert queue.xoff and transitions == [(0, True)]
    model.delivered(plain.meta, plain.cells_used)
    assert queue.pfc_occupancy == 16 and queue.xoff
    for out in carved:
        model.delivered(out.meta, out.cells_used)
    assert queue.xoff and transitions == [(0, True)]
    model.delivered(more.meta, more.cells_used)
    assert not queue.xoff and transitions == [(0, True), (0, False)]


def test_rollback_from_carve():
    model = carve_model(carve=300)
    out = model.receive(0, response(8000, bad_icrc=True))
    assert out.admitted and out.carved and out.reason == "icrc"
    assert model.carve_port_used[0] == 0 and model.queues[0].carve_used == 0 and model.charged_total == 0
    assert model.port_stats[0]["DROP_ICRC"] == 1 and model.port_stats[0]["CARVE_ADMIT"] == 1
    assert model.qp(QPN).occ == 0

    # no QP uncharge, so a QP removed and installed again counts no generation mismatch
    before = model.receive(0, send(500))
    install(model, OTHER_QPN, valid=False)
    install(model, OTHER_QPN)
    model.receive(0, response(500, qpn=OTHER_QPN, bad_icrc=True))
    assert model.global_stats["UNCH_GEN_MISMATCH"] == 0
    model.delivered(before.meta, before.cells_used)

    # an aborted carved frame is rolled back the same way
    out = model.receive(0, response(3000), aborted=True)
    assert out.carved and out.reason == "abort" and model.carve_port_used[0] == 0
    assert model.charged_total == 0


def test_surplus_from_carve():
    model = carve_model()
    # a READ response padded beyond its IP length fails its length check, so take the surplus of a short one
    frame = packets.roce_sized(QPN, 60, opcode=packets.OP_RC_READ_MIDDLE)
    out = model.receive(0, packets.with_fcs(frame))
    assert out.carved and out.charge == out.cells_used == 1
    tagged = packets.roce_sized(QPN, 66, opcode=packets.OP_RC_READ_MIDDLE, tags=((0x8100, 0, 1),))
    out2 = model.receive(0, packets.with_fcs(tagged))
    assert out2.carved and out2.charge == ceil_div(66 + 4, 64) == out2.cells_used
    model.delivered(out.meta, out.cells_used)
    model.delivered(out2.meta, out2.cells_used)
    assert model.carve_port_used[0] == 0 and model.charged_total == 0


def test_lowered_carve_misses_until_drained():
    model = carve_model(carve=100)
    held = [model.receive(0, response(1000, psn=index)) for index in range(5)]
    assert model.carve_port_used[0] == 80
    model.write(regs.port_reg(0, regs.P_CARVE), 40)
    model.write(regs.COMMIT, 1)
    out = model.receive(0, response(60))
    assert not out.carved and model.port_stats[0]["CARVE_MISS"] == 1
    for out in held[:3]:
        model.delivered(out.meta, out.cells_used)
    assert model.carve_port_used[0] == 32
    assert model.receive(0, response(60, psn=9)).carved

    # cleared: no carve and no miss, and the carved cells drain to zero
    model.write(regs.port_reg(0, regs.P_CARVE), 0)
    model.write(regs.COMMIT, 1)
    out = model.receive(0, response(60, psn=10))
    assert not out.carved and model.port_stats[0]["CARVE_MISS"] == 1
    for out in held[3:]:
        model.delivered(out.meta, out.cells_used)
    assert model.carve_port_used[0] == 1


def test_override_keeps_accounting_queue():
    model = carve_model()
    install(model, QPN, ovr_en=True, ovr_prio=6)
    out = model.receive(0, response(500, tags=((0x8100, 3, 1),)))
    assert out.carved and out.meta.qprio == 6 and out.meta.aprio == 3
    assert model.queues[3].carve_used == cells_of(500) and model.queues[6].carve_used == 0


def test_ports_have_own_carve():
    model = carve_model(carve=20, ports=4)
    for port in range(4):
        for index in range(3):
            model.receive(port, response(600, psn=index))
    assert model.carve_port_used == [20, 20, 20, 20]
    assert [model.port_stats[port]["CARVE_MISS"] for port in range(4)] == [1, 1, 1, 1]
    assert model.status_register(regs.port_reg(2, regs.P_CARVE_USED)) == 20
    assert model.status_register(regs.SHARED_USED) == 4 * cells_of(600)
    assert model.status_register(regs.CHARGED) == 4 * 3 * cells_of(600)


def test_reset_clears_carve():
    model = carve_model()
    model.receive(0, response())
    model.reset()
    assert model.carve_port_used == [0] and model.queues[0].carve_used == 0
    assert model.regs[regs.port_reg(0, regs.P_CARVE)] == 0 and model.port_cfg(0, regs.P_CARVE) == 0
    assert model.port_stats[0]["CARVE_ADMIT"] == 0 and model.status_register(regs.SHARED_USED) == 0


def test_carve_register_fields():
    model = KpModel(1)
    addr = regs.port_reg(0, regs.P_CARVE)
    model.write(addr, 0xFFFFFFFF)
    assert model.regs[addr] == 0x3FFF
    model.write(regs.port_reg(0, regs.P_CARVE_USED), 5)
    model.write(regs.SHARED_USED, 5)
    assert model.status_register(regs.port_reg(0, regs.P_CARVE_USED)) == 0
    assert model.status_register(regs.SHARED_USED) == 0
    assert regs.port_stat(0, "CARVE_ADMIT") == 0x2000 + 8 * 28
    assert regs.port_stat(3, "CARVE_MISS") == 0x2300 + 8 * 29


def test_undo_carved():
    model = carve_model()
    out = model.receive(0, response())
    model.undo_admission(out)
    assert model.carve_port_used[0] == 0 and model.port_stats[0]["CARVE_ADMIT"] == 0
    assert model.port_stats[0]["ADMIT"] == 0 and model.qp(QPN).occ == 0
