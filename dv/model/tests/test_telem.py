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


# windows, each computed by hand in the comment above it, with the KP1 decision bound of 64 cycles; a change
# that must have happened by a cycle counts as certain from the cycle after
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
    """Registers a delivered packet; its bounds land in the list returned once they are known."""
    given = []
    depths.delivered(frame, offers, given.append)
    return given


def pair(window):
    return window.low, window.high


def test_window_lone_packet():
    # nothing else of the queue is charged in cycles 10 to 40
    depths = DepthWindow(64)
    lone = run(depths, Frame(0, 0, 2, 2), 10, 20, [40, 41])
    depths.flush()
    assert pair(lone[0].enq) == pair(lone[0].deq) == (0, 0)


def test_window_waits_for_later_beats():
    # the bounds of a packet are given once the 24 host beats after its first are in
    depths = DepthWindow(64)
    given = run(depths, Frame(0, 0, 2, 2), 10, 20, [40, 41])
    for index in range(22):
        run(depths, Frame(0, 1, 1, 1), 50 + index, 50 + index, [100 + index])
    assert not given
    run(depths, Frame(0, 1, 1, 1), 80, 80, [130])
    assert len(given) == 1


def test_window_fill_and_drain():
    # a filler of 40 beats (queue 7) offered at 500 to 539, then three 2-cell frames of queue 0 with first and
    # last beats at 10/15, 20/25 and 30/35, decided by 79, 89 and 99, so certain from 80, 90 and 100; their
    # beats are offered at 1000 to 1005, and their cells may leave from the offers 24 beats earlier, 516 to 521
    depths = DepthWindow(64)
    filler = Frame(0, 7, 40, 40)
    first, second, third = Frame(0, 0, 2, 2), Frame(0, 0, 2, 2), Frame(0, 0, 2, 2)
    run(depths, filler, 1, 5)
    run(depths, first, 10, 15)
    run(depths, second, 20, 25)
    run(depths, third, 30, 35)
    deliver(depths, filler, list(range(500, 540)))
    assert [depths.deq_exact(first, 1000), depths.deq_exact(second, 1002), depths.deq_exact(third, 1004)] == \
        [4, 2, 0]
    given = [deliver(depths, first, [1000, 1001]), deliver(depths, second, [1002, 1003]),
             deliver(depths, third, [1004, 1005])]
    depths.flush()
    bounds = [entry[0] for entry in given]

    # first: no frame before it, so ENQ_DEPTH is 0; from its last beat (15) the other two may be charged, from
    # 20 and 30, which makes 4, and neither is certain at 15
    assert pair(bounds[0].enq) == (0, 0) and pair(bounds[0].deq) == (0, 4)
    # second: first may be charged at 20 (2), third from 30 (4); first is certain from 80 and third from 100,
    # but nothing is certain at the start of either window
    assert pair(bounds[1].enq) == (0, 2) and pair(bounds[1].deq) == (0, 4)
    # third: first and second (4) both may be charged at 30, neither is certain there
    assert pair(bounds[2].enq) == (0, 4) and pair(bounds[2].deq) == (0, 4)


def test_window_overtaken():
    # early (4 cells of queue 0, last beat at 101, certain from 166) waits in a lower priority while late
    # (first beat at 200, last at 201) is offered at 300; a 30-beat packet of queue 5 comes between late and
    # early on the host, so early's cells (beats 72 to 75) may leave only from the offers of beats 48 to 51,
    # 316 to 319; after (3 cells, first beat at 250) may be charged from 250 and is certain only from 316;
    # so the occupancy without late is 4 from 200, up to 7 from 250, and ENQ_DEPTH holds early alone
    depths = DepthWindow(64)
    early, late, after = Frame(0, 0, 4, 4), Frame(0, 0, 2, 2), Frame(0, 0, 3, 3)
    middle = Frame(0, 5, 30, 30)
    run(depths, Frame(0, 7, 40, 40), 1, 2, list(range(120, 160)))
    run(depths, early, 100, 101)
    run(depths, late, 200, 201)
    run(depths, middle, 210, 211)
    run(depths, after, 250, 251)
    given = deliver(depths, late, [300, 301])
    deliver(depths, middle, list(range(310, 340)))
    deliver(depths, early, [400, 401, 402, 403])
    deliver(depths, after, [404, 405, 406])
    depths.flush()
    assert pair(given[0].enq) == (4, 4) and pair(given[0].deq) == (4, 7)


def test_window_released_before():
    # early's cells leave from the offers 176 to 179 (24 beats before its own) and by 200 to 203, so a window
    # that starts at 210 does not see it
    depths = DepthWindow(64)
    early = Frame(0, 0, 4, 4)
    run(depths, early, 100, 110)
    run(depths, Frame(0, 7, 40, 40), 1, 2, list(range(160, 200)))
    deliver(depths, early, [200, 201, 202, 203])
    given = run(depths, Frame(0, 0, 2, 2), 210, 220, [300, 301])
    depths.flush()
    assert pair(given[0].enq) == pair(given[0].deq) == (0, 0)


def test_window_surplus():
    # a frame that is not IP, charged 144 and stored in 2 cells, offered at 30 and 31: from 25, the first
    # beat of the next frame, it may hold all 144 until its surplus (by 30) and first cell (by 30) are gone at
    # 31, leaving 1 until 32; the next frame's last beat is at 26, so DEQ_DEPTH's window starts there
    depths = DepthWindow(64)
    other = Frame(0, 0, 144, 2)
    packet = Frame(0, 0, 2, 2)
    run(depths, other, 10, 20)
    run(depths, packet, 25, 26)
    deliver(depths, other, [30, 31])
    given = deliver(depths, packet, [40, 41])
    depths.flush()
    assert pair(given[0].enq) == pair(given[0].deq) == (0, 144)


def test_window_rollback():
    # a failed frame (last beat at 30) keeps its charge of 6 until at most 94, so a window from 40 to 50 may
    # include it, and a frame arriving after 95 cannot
    depths = DepthWindow(64)
    run(depths, Frame(0, 0, 6, 6, forwarded=False), 10, 30)
    given = run(depths, Frame(0, 0, 2, 2), 40, 45, [50, 51])
    later = run(depths, Frame(0, 0, 2, 2), 96, 100, [110, 111])
    depths.flush()
    assert pair(given[0].enq) == pair(given[0].deq) == (0, 6)
    assert pair(later[0].enq) == pair(later[0].deq) == (0, 0)


def test_window_fcs_cell():
    # a packet of 61 bytes without a trailer is stored in 2 cells with 1 beat, offered at 40; both cells leave
    # by that offer, so a window from 41 does not see them
    depths = DepthWindow(64)
    run(depths, Frame(0, 0, 2, 2), 10, 11, [40])
    given = run(depths, Frame(0, 0, 1, 1), 41, 42, [60])
    depths.flush()
    assert pair(given[0].enq) == pair(given[0].deq) == (0, 0)


def test_window_other_queues():
    depths = DepthWindow(64)
    run(depths, Frame(0, 1, 10, 10), 1, 2)
    run(depths, Frame(1, 0, 10, 10), 1, 2)
    given = run(depths, Frame(0, 0, 2, 2), 5, 6, [40, 41])
    depths.flush()
    assert pair(given[0].enq) == pair(given[0].deq) == (0, 0)


def test_window_from_model_outcomes():
    # three 1000-byte frames (16 cells each) behind a filler of 16 beats, decided by the model: its prefix sums
    # are 0, 16 and 32, and each lies in the ENQ_DEPTH bounds, whose top is the earlier frames' charges
    model = model_with_qps()
    model.write(regs.port_reg(0, regs.P_CFG), 7 << 1)
    depths = model.telem.depths
    assert depths.decide_cycles == 64
    filler = model.receive(0, packets.with_fcs(packets.raw_l2(1020)))
    run(depths, filler, 1, 16, list(range(100, 116)))
    outcomes = []
    for index in range(3):
        outcome = model.receive(0, packets.with_fcs(packets.roce_sized(QPN, 1000, psn=index)))
        run(depths, outcome, 200 + 100 * index, 215 + 100 * index)
        outcomes.append(outcome)
    assert [outcome.enq_depth for outcome in outcomes] == [0, 16, 32]
    assert [depths.deq_exact(outcome, 900) for outcome in outcomes] == [32, 16, 0]
    given = [deliver(depths, outcome, list(range(offer, offer + 16)))
             for outcome, offer in zip(outcomes, (900, 920, 940))]
    depths.flush()
    for outcome, entry in zip(outcomes, given):
        assert entry[0].enq.holds(outcome.enq_depth) and entry[0].enq.high == outcome.enq_depth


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
    copies = clone.telem.depths
    assert depths.frame(first) is not None and copies.frame(first) is None
    copied = copies.queues[0][0].outcome
    assert copies.frame(copied).charge == 16
    given = deliver(copies, copied, list(range(100, 116)))
    deliver(copies, copies.queues[0][1].outcome, list(range(120, 136)))
    copies.flush()
    assert pair(given[0].deq) == (0, 16)
    given = deliver(depths, first, list(range(200, 216)))
    depths.flush()
    assert pair(given[0].deq) == (0, 16)
