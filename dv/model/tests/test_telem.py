import pytest

from kpmodel import KpModel, packets, qp_data, regs
from kpmodel.model import Meta, ce_rewrite, parse_header
from kpmodel.telem import (DEPTH_MAX, DepthWindow, EnableWindow, frame_problems, host_beats, last_keep,
                           parse_trailer, saturate, stored_cells, trailer)

QPN = 0x001001
OVERRIDE_QPN = 0x001002


def model_with_qps():
    model = KpModel(1)
    model.write(regs.SHARED_POOL, 16000)
    model.write(regs.queue_reg(0, 0, regs.Q_ALPHA), 3)
    model.write(regs.COMMIT, 1)
    for qpn, fields in ((QPN, {}), (OVERRIDE_QPN, {"ovr_en": True, "ovr_prio": 5})):
        data = qp_data(qpn, **fields)
        model.write(regs.QP_INDEX, qpn & 0xFFF)
        model.write(regs.QP_DATA_LO, data & 0xFFFFFFFF)
        model.write(regs.QP_DATA_HI, data >> 32)
        model.write(regs.QP_CMD, regs.QP_CMD_WRITE)
    model.write(regs.CTRL, 0x101)
    return model


# trailer and host beats
def test_trailer_word():
    assert trailer(5, 3) == bytes([0x00, 0x01, 0x40, 0x03])
    assert trailer(16383, 0) == bytes([0x0F, 0xFF, 0xC0, 0x00])
    assert trailer(20000, 16384) == bytes([0x0F, 0xFF, 0xFF, 0xFF])
    fields = parse_trailer(bytes([0xA0, 0x01, 0x40, 0x03]))
    assert (fields.reserved, fields.enq, fields.deq) == (0xA, 5, 3)
    assert saturate(-2) == 0 and saturate(DEPTH_MAX + 1) == DEPTH_MAX


# frame length: stored cells, beats with and without the trailer, bytes of the last beat
LENGTHS = {
    60: (1, 1, 1, 64, 60),
    61: (2, 2, 1, 1, 61),
    62: (2, 2, 1, 2, 62),
    63: (2, 2, 1, 3, 63),
    64: (2, 2, 1, 4, 64),
    65: (2, 2, 2, 5, 1),
    124: (2, 2, 2, 64, 60),
    125: (3, 3, 2, 1, 61),
    128: (3, 3, 2, 4, 64),
    9212: (144, 144, 144, 64, 60),
}


@pytest.mark.parametrize("length", sorted(LENGTHS))
def test_length_classes(length):
    cells, stamped_beats, beats, stamped_keep, keep = LENGTHS[length]
    assert stored_cells(length) == cells
    assert host_beats(length, True) == stamped_beats == cells
    assert host_beats(length, False) == beats
    assert last_keep(length, True) == stamped_keep
    assert last_keep(length, False) == keep


def test_extra_beat_classes():
    extra = [length for length in range(60, 300) if host_beats(length, True) > host_beats(length, False)]
    assert all(length % 64 in (61, 62, 63, 0) for length in extra)
    assert len(extra) == 16


def test_tuser_bit():
    meta = Meta(port=0, qprio=1, length=100, roce=False, qpn=0, gen=0, opcode=0, psn=0, cein=False, mark=False,
                cells=2, aprio=1, telem=True)
    first = meta.pack_first()
    assert first >> 93 & 1
    unpacked = Meta.unpack(first, 0)
    assert unpacked.telem and unpacked == Meta.unpack(first & ~(1 << 93), 0)


# enable window
def test_enable_window():
    window = EnableWindow(2)
    assert window.allowed(0, 50) == {False}
    for cycle in range(90, 105):
        window.beat_accepted(cycle)
    # beats from cycle 100 on count, those before do not
    window.written(0, 1, 100)
    for cycle in range(105, 130):
        window.beat_accepted(cycle)
    # the 24th beat from cycle 100 is accepted in cycle 123
    assert window.writes[0][0].settled == 123
    assert window.allowed(0, 99) == {False}
    assert window.allowed(0, 100) == {False, True}
    assert window.allowed(0, 123) == {False, True}
    assert window.allowed(0, 124) == {True}
    assert window.allowed(1, 124) == {False}

    # a second write with no host beat after it leaves both values open
    window.written(0, 0, 200)
    assert window.allowed(0, 150) == {True}
    assert window.allowed(0, 400) == {True, False}
    window.reset()
    assert window.allowed(0, 400) == {False}


# enqueue depth from the model
def test_enq_depth_prefix_sums():
    model = model_with_qps()
    # charges: 1000 -> ceil(1004 / 64) = 16, 60 -> 1, 200 -> 4, UDP 61 -> 2
    frames = [packets.roce_sized(QPN, 1000), packets.roce_sized(QPN, 60), packets.roce_sized(QPN, 200),
              packets.udp_sized(61)]
    depths = []
    for frame in frames:
        outcome = model.receive(0, packets.with_fcs(frame))
        assert outcome.forwarded
        depths.append(outcome.enq_depth)
    assert depths == [0, 16, 17, 21]


def test_enq_depth_non_ip_surplus():
    model = model_with_qps()
    first = model.receive(0, packets.with_fcs(packets.raw_l2(100)))
    # charged ceil(9216 / 64) = 144, stored ceil(104 / 64) = 2
    assert first.meta.cells == 144 and first.cells_used == 2
    second = model.receive(0, packets.with_fcs(packets.raw_l2(100)))
    assert second.enq_depth == 2


def test_enq_depth_of_accounting_queue():
    model = model_with_qps()
    plain = model.receive(0, packets.with_fcs(packets.roce_sized(QPN, 500)))
    moved = model.receive(0, packets.with_fcs(packets.roce_sized(OVERRIDE_QPN, 500)))
    last = model.receive(0, packets.with_fcs(packets.roce_sized(QPN, 500)))
    assert moved.meta.qprio == 5 and moved.meta.aprio == 0
    # 500 bytes are charged 8 cells
    assert (plain.enq_depth, moved.enq_depth, last.enq_depth) == (0, 8, 16)


# windows, each computed by hand in the comment above it
class Frame:
    """Stand-in for a model outcome."""

    def __init__(self, port, aprio, charge, stored, forwarded=True):
        self.meta = Meta(port=port, qprio=aprio, length=0, roce=False, qpn=0, gen=0, opcode=0, psn=0, cein=False,
                         mark=False, cells=charge, aprio=aprio)
        self.cells_used = stored
        self.admitted = True
        self.forwarded = forwarded


def run(depths, frame, first, last, offers=None):
    depths.started(frame, first)
    depths.ended(frame, last)
    if offers is None:
        return None
    return deliver(depths, frame, offers)


def deliver(depths, frame, offers):
    bounds = depths.bounds(frame, offers[0])
    depths.delivered(frame, offers)
    return bounds


def pair(window):
    return window.low, window.high


def test_window_lone_packet():
    # nothing else of the queue is charged in cycles 10 to 40
    depths = DepthWindow()
    lone = Frame(0, 0, 2, 2)
    bounds = run(depths, lone, 10, 20, [40, 41])
    assert pair(bounds.enq) == pair(bounds.deq) == (0, 0)


def test_window_fill_and_drain():
    depths = DepthWindow()
    filler = Frame(0, 7, 16, 16)
    run(depths, filler, 1, 5)
    first, second, third = Frame(0, 0, 2, 2), Frame(0, 0, 2, 2), Frame(0, 0, 2, 2)
    run(depths, first, 10, 15)
    run(depths, second, 20, 25)
    run(depths, third, 30, 35)
    depths.delivered(filler, list(range(100, 116)))

    # first, offered at 1000: no frame came before it; from its last beat (15) to 1000 the other two may be
    # charged from 20 and 30 and need not be before 1000
    assert depths.deq_exact(first, 1000) == 4
    bounds = deliver(depths, first, [1000, 1001])
    assert pair(bounds.enq) == (0, 0) and pair(bounds.deq) == (0, 4)

    # second, offered at 1002: first may be charged from 10, so 2 at its first beat (20); from 25 on first
    # (2) and third (from 30, 2) make 4, first's cells leave by 1000 and 1001 and may leave from 100 and 101,
    # the offers 16 beats before theirs, and first is certain only from 1000, so the low end stays 0
    assert depths.deq_exact(second, 1002) == 2
    bounds = deliver(depths, second, [1002, 1003])
    assert pair(bounds.enq) == (0, 2) and pair(bounds.deq) == (0, 4)

    # third, offered at 1004: first and second are both held at 30, and nothing follows it
    assert depths.deq_exact(third, 1004) == 0
    bounds = deliver(depths, third, [1004, 1005])
    assert pair(bounds.enq) == (0, 4) and pair(bounds.deq) == (0, 4)


def test_window_released_before():
    # a frame whose cells have all left by the offers 200 to 203 is outside a window that starts at 210
    depths = DepthWindow()
    early = Frame(0, 0, 4, 4)
    run(depths, early, 100, 110)
    run(depths, Frame(0, 7, 40, 40), 1, 2, list(range(160, 200)))
    depths.delivered(early, [200, 201, 202, 203])
    late = Frame(0, 0, 2, 2)
    bounds = run(depths, late, 210, 220, [300, 301])
    assert pair(bounds.enq) == pair(bounds.deq) == (0, 0)


def test_window_overtaken():
    # early (4 cells, first beat at 100) waits in a lower priority while late (first beat at 150) is offered
    # at 300: early may be charged from 100 and leaves nothing before its own offer, so both bounds reach 4,
    # and a frame that arrives after late (at 250) counts in DEQ_DEPTH's window only
    depths = DepthWindow()
    early = Frame(0, 0, 4, 4)
    late = Frame(0, 0, 2, 2)
    after = Frame(0, 0, 3, 3)
    run(depths, early, 100, 110)
    run(depths, late, 150, 160)
    run(depths, after, 250, 260)
    bounds = deliver(depths, late, [300, 301])
    assert pair(bounds.enq) == (0, 4) and pair(bounds.deq) == (0, 7)


def test_window_surplus():
    # a frame that is not IP, charged 144 and stored in 2 cells, offered at 30 and 31: from 25, the first
    # beat of the next frame, it may hold all 144 until 30, when the surplus (latest 30) and its first cell are
    # gone, leaving 1 until 31; the next frame's last beat is at 26, so DEQ_DEPTH's window starts there
    depths = DepthWindow()
    other = Frame(0, 0, 144, 2)
    packet = Frame(0, 0, 2, 2)
    run(depths, other, 10, 20)
    run(depths, packet, 25, 26)
    depths.delivered(other, [30, 31])
    bounds = deliver(depths, packet, [40, 41])
    assert pair(bounds.enq) == pair(bounds.deq) == (0, 144)


def test_window_rollback():
    # a failed frame may keep its charge of 6 for ROLLBACK_CYCLES after its last beat, so a window from 40 to 50
    # may include it; a frame arriving 3,000 cycles later cannot
    depths = DepthWindow()
    failed = Frame(0, 0, 6, 6, forwarded=False)
    run(depths, failed, 10, 30)
    bounds = run(depths, Frame(0, 0, 2, 2), 40, 45, [50, 51])
    assert pair(bounds.enq) == pair(bounds.deq) == (0, 6)
    bounds = run(depths, Frame(0, 0, 2, 2), 3000, 3005, [3010, 3011])
    assert pair(bounds.enq) == pair(bounds.deq) == (0, 0)


def test_window_fcs_cell():
    # a packet of 61 bytes without a trailer is stored in 2 cells with 1 beat; its second cell leaves by the
    # offer of the next host beat (60), so a window of 45 to 60 sees it at most until then
    depths = DepthWindow()
    short = Frame(0, 0, 2, 2)
    run(depths, short, 10, 11, [40])
    bounds = run(depths, Frame(0, 0, 1, 1), 45, 46, [60])
    assert pair(bounds.enq) == pair(bounds.deq) == (0, 1)


def test_window_other_queues():
    depths = DepthWindow()
    run(depths, Frame(0, 1, 10, 10), 1, 2)
    run(depths, Frame(1, 0, 10, 10), 1, 2)
    bounds = run(depths, Frame(0, 0, 2, 2), 5, 6, [40, 41])
    assert pair(bounds.enq) == pair(bounds.deq) == (0, 0)


def test_window_from_model_outcomes():
    # three 1000-byte frames (16 cells each) behind a filler of 16 beats, decided by the model: its prefix sums
    # are 0, 16 and 32, and each lies in the ENQ_DEPTH bounds, which hold the earlier frames only
    model = model_with_qps()
    model.write(regs.port_reg(0, regs.P_CFG), 7 << 1)
    depths = model.telem.depths
    filler = model.receive(0, packets.with_fcs(packets.raw_l2(1020)))
    run(depths, filler, 1, 16, list(range(100, 116)))
    outcomes = []
    for index in range(3):
        outcome = model.receive(0, packets.with_fcs(packets.roce_sized(QPN, 1000, psn=index)))
        run(depths, outcome, 200 + 100 * index, 215 + 100 * index)
        outcomes.append(outcome)
    assert [outcome.enq_depth for outcome in outcomes] == [0, 16, 32]
    assert [depths.deq_exact(outcome, 900) for outcome in outcomes] == [32, 16, 0]
    for outcome, offer in zip(outcomes, (900, 920, 940)):
        bounds = deliver(depths, outcome, list(range(offer, offer + 16)))
        assert bounds.enq.holds(outcome.enq_depth) and bounds.enq.high == outcome.enq_depth


# the frame's own checks
def test_frame_problems():
    good = [packets.roce_sized(QPN, 300), packets.roce_sized(QPN, 300, ipv=6),
            packets.roce_sized(QPN, 300, tags=((packets.TPID_STAG, 1, 5), (packets.TPID_CTAG, 2, 6))),
            packets.udp_sized(200), packets.udp_sized(60, tags=((packets.TPID_CTAG, 0, 5),)),
            packets.raw_l2(100), packets.tcp_ip(b"\x00" * 40)]
    for frame in good:
        assert frame_problems(frame) == {}

    # the CE rewrite keeps every check
    for ipv in (4, 6):
        frame = packets.roce_sized(QPN, 300, ipv=ipv, ecn=2)
        assert frame_problems(ce_rewrite(frame, parse_header(frame))) == {}

    bad_icrc = packets.roce_sized(QPN, 300, bad_icrc=True)
    assert list(frame_problems(bad_icrc)) == ["ICRC"]
    assert list(frame_problems(packets.corrupt_ipv4_checksum(good[0], 14))) == ["IPv4 checksum"]
    shorter = packets.set_ip_length(packets.udp_sized(200), 14, -1)
    assert list(frame_problems(shorter)) == ["IP length"]
    damaged = bytearray(good[1])
    damaged[100] ^= 1
    assert sorted(frame_problems(bytes(damaged))) == ["ICRC", "UDP checksum"]


def test_model_copy():
    # a copy of the model finds its own copies of the frames, and the original still finds its frames
    model = model_with_qps()
    depths = model.telem.depths
    first = model.receive(0, packets.with_fcs(packets.roce_sized(QPN, 1000)))
    second = model.receive(0, packets.with_fcs(packets.roce_sized(QPN, 1000, psn=1)))
    run(depths, first, 10, 25)
    run(depths, second, 30, 45)
    clone = model.copy()
    assert depths.frame(first) is not None and clone.telem.depths.frame(first) is None
    copied = clone.telem.depths.queues[0][0].outcome
    assert clone.telem.depths.frame(copied).charge == 16
    bounds = deliver(clone.telem.depths, copied, list(range(100, 116)))
    assert pair(bounds.deq) == (0, 16)
    deliver(clone.telem.depths, clone.telem.depths.queues[0][1].outcome, list(range(120, 136)))
    bounds = deliver(depths, first, list(range(200, 216)))
    assert pair(bounds.deq) == (0, 16)
