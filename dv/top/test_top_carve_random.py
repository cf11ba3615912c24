import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv
from kpenv import HOST_BYTES, packets, regs, watchdog
from kpmac import wire_record
from kpmodel import Meta
from kpmodel.model import CAP_MARGIN, NUM_CELLS, ceil_div, parse_header

SHARED_POOL = 9000
FLOOR = 16
ALPHA = 7
# longer than a run, so that only the first CE arrival of a QP asks for a CNP
CNP_INTERVAL = 4095
# In the mixed and fill phases the sources hold while the model has more cells charged than this. With every
# port's frame in flight on top, the shared pool never runs out and the cap is never near, so no pool or cap
# decision depends on when the host read a cell.
CHARGE_LIMIT = 7000
CAP_LIMIT = NUM_CELLS - CAP_MARGIN

# Scheduling priority with a quantum of 0, which is never served. A carved packet scheduled there holds its
# cells until the quantum is restored, so the carve check of its port has a known lower bound.
PARKED = 7
PARKED_QUANTUM = 2048

QPNS_PLAIN = (0x000F01, 0x010F02, 0x000F03, 0x020F04)
QPNS_OVERRIDE = ((0x000F11, 6), (0x030F12, 1), (0x000F13, 4))
QPN_PARKED = 0x000F21
# a credit limit of one cell, so that every frame of two cells or more that reaches the limit check is over it
QPN_LIMITED = 0x040F31
UNKNOWN_QPN = 0x000F7F
QPNS_INSTALLED = QPNS_PLAIN + tuple(qpn for qpn, _ in QPNS_OVERRIDE) + (QPN_PARKED, QPN_LIMITED)

READ_OPCODES = (0x0D, 0x0E, 0x0F, 0x10)
ORDINARY_OPCODES = (0x00, 0x04, 0x06, 0x0A, 0x11)
# the neighbours of the RC READ response range and the READ responses of RD and XRC, none of them carved
NEAR_OPCODES = (0x0C, 0x11, 0x12, 0x4D, 0x4E, 0x4F, 0x50, 0xAD, 0xB0, 0x2D, 0x30)
AETH_OPCODES = (0x0D, 0x0F, 0x10, 0x11, 0x12, 0x4D, 0x4F, 0x50, 0xAD, 0xB0)
# payload of a READ response at the largest path MTU
READ_PAYLOAD_MAX = 4096

KINDS = (
    ("read", 42), ("read_limited", 3), ("read_bad_icrc", 4), ("read_fcs", 1),
    ("read_unknown_qp", 2), ("roce", 18), ("roce_override", 6), ("roce_limited", 3), ("near_opcode", 6),
    ("udp", 7), ("raw", 4), ("bad_icrc", 2), ("unknown_qp", 2),
)
READ_KINDS = ("read", "read_limited", "read_bad_icrc", "read_fcs")

CARVE_CHOICES = {1: (0, 24, 90, 300, 700), 4: (0, 18, 60, 200, 400)}

CYCLES = {1: 150000, 4: 130000}
PHASES = (("mixed", 40), ("fill", 35), ("quiet", 25), ("exhaust", 8), ("overrun", 8))
MIXED_CYCLES = (2000, 9000)
FILL_CYCLES = (2000, 10000)
COMMIT_PERIOD = (1500, 7000)

# the block decides a frame, and rolls a failed one back, within this many cycles of its last beat
DECISION_CYCLES = {1: 64, 4: 1024}
# a rollback reaches the carve by the third cycle after its verdict
ROLLBACK_CYCLES = 3
DRAIN_QUIET = 20000

# stalled phases: the host reads nothing, so the model's pools are the block's
STALLED_KINDS = {
    "exhaust": (("read", 22), ("read_limited", 3), ("roce", 45), ("roce_override", 12), ("roce_limited", 6),
                ("near_opcode", 6), ("unknown_qp", 2), ("read_unknown_qp", 2)),
    "overrun": (("read", 60), ("read_limited", 10), ("roce", 15), ("roce_override", 5), ("roce_limited", 3),
                ("near_opcode", 3), ("unknown_qp", 2), ("read_unknown_qp", 2)),
    "cap": (("read", 25), ("roce", 45), ("roce_override", 15), ("near_opcode", 10), ("unknown_qp", 3),
            ("read_unknown_qp", 2)),
}
# shared cells an exhaust or overrun phase may use on top of those charged at its start
STALLED_POOL = {1: (150, 700), 4: (60, 300)}
STALLED_CYCLES = {1: (2500, 6000), 4: (5000, 10000)}
# shares of the run by which an exhaust and an overrun phase have been run at least once
STALLED_BY = (("exhaust", 0.1), ("overrun", 0.6))
# The host output reads up to this many cells ahead of host_tready and releases them. A stalled phase starts
# with a filler of exactly that charge on a queue of its own, so the reads ahead take cells of its floor only.
HOST_STAGE = 16
FILLER_BYTES = 1000
# a shared pool that no charge of the cap phase can fill, so the cap is the only check a frame can fail there
CAP_POOL = 32767
CAP_FRAME = 1600
CAP_REORDER_FRAMES = 3
CAP_CYCLES = 50000
# cells of cap drops the cap phase asks for beyond those its first undecided frame leaves room for
CAP_OVER = 400
# wait before the cap drop counters decide the undecided frames left at the tails of the queues
TAIL_WAIT = 600
# lowers the model's charged cells while it decides a frame whose cap check may go either way, so that the
# model admits it
FORCED = 4 * NUM_CELLS


def carve_used(model, port):
    return model.carve_port_used[port]


def charge_of(frame):
    """Cells charged for an IP frame without its FCS, by the rule of Classification."""
    hdr = parse_header(frame)
    return ceil_div(max(hdr.l3off + hdr.ip_len, 60 + 4 * hdr.ntags) + 4, 64)


def roce_base(opcode, ipv, ntags):
    """Length without FCS of a RoCEv2 frame with no payload beyond its AETH."""
    aeth = 4 if opcode in AETH_OPCODES else 0
    return 14 + 4 * ntags + (20 if ipv == 4 else 40) + 8 + 12 + aeth + 4


def roce_frame(qpn, opcode, length, psn, ipv, tags, ecn, dscp, bad_icrc=False):
    """A RoCEv2 frame of the opcode, length bytes long without FCS or its shortest, with an AETH where the
    opcode carries one."""
    aeth = (0x1F000000 | (psn & 0xFFFFFF)).to_bytes(4, "big") if opcode in AETH_OPCODES else b""
    room = max(length - roce_base(opcode, ipv, len(tags)), 0)
    payload = aeth + bytes((psn + 5 * i) & 0xFF for i in range(room))
    return packets.roce(qpn, psn=psn, opcode=opcode, payload=payload, ipv=ipv, tags=tags, ecn=ecn, dscp=dscp,
                        pad_to=length, bad_icrc=bad_icrc)


def mixed_ready(rng):
    """Host stalls of a mixed phase: runs of random ready with stalls of a few hundred cycles among them."""
    while True:
        busy = rng.choice((0.1, 0.4, 0.7))
        for _ in range(rng.randint(50, 1500)):
            yield rng.random() < busy
        for _ in range(rng.randint(0, 600)):
            yield True


class Sources:
    """Random frames for every port, drawn as the driver asks for them while the phase lets the MAC send.

    A READ response is sent only when the block's carve check can have one outcome. Its window runs from the
    carved cells the block cannot have released (those parked) to the model's count plus the rollbacks that
    may not have reached the carve yet. A READ response that could fall either way is sent as a SEND."""

    def __init__(self, test, rng):
        self.test = test
        self.env = test.env
        self.rng = rng
        env = self.env
        self.on = False
        self.index = 0
        self.psn = 0
        self.kinds = {}
        self.read_share = 1.0
        self.park_share = 0.2
        self.max_frame = [9216] * env.num_ports
        self.trust_dscp = [False] * env.num_ports
        self.default_prio = [0] * env.num_ports
        self.names = [kind for kind, _ in KINDS]
        self.weights = [weight for _, weight in KINDS]
        self.figures = dict.fromkeys(("exact fit", "one over", "aimed fit", "over the carve", "certain admit",
                                      "certain miss", "either way", "carve off", "frozen"), 0)
        self.mode = None
        self.pool_port = 0
        self.lossy = [list(range(PARKED))] * env.num_ports
        self.phase_prios = self.lossy
        self.filler = [None] * env.num_ports
        self.stalled_figures = dict.fromkeys(("drawn to fit", "drawn to miss", "no room", "frozen"), 0)
        for port in range(env.num_ports):
            env.driver.set_source(port, self._source(port))
            env.driver.gap[port] = self._gap

    def _gap(self):
        rng = self.rng
        return 0 if rng.random() < 0.95 else rng.randint(1, 200)

    def _source(self, port):
        def source(_port, cycle):
            if self.filler[port] is not None:
                record, self.filler[port] = self.filler[port], None
                record.drawn = cycle
                record.mode = None
                return record
            if not self.on:
                return None
            if self.mode is None:
                if self.env.model.charged_total > CHARGE_LIMIT:
                    return None
                record = self.draw(port)
            else:
                record = self.draw_stalled(port)
                if record is None:
                    return None
            record.drawn = cycle
            record.mode = self.mode
            return record
        return source

    # draws
    def length(self, minimum, maximum):
        rng = self.rng
        pick = rng.random()
        if pick < 0.3:
            top = max((maximum - 60) // 64, 0)
            length = 64 * rng.randint(0, top) + rng.choice((56, 59, 60, 61, 64, 65))
        elif pick < 0.45:
            length = minimum
        elif pick < 0.85:
            length = rng.randint(minimum, min(1600, maximum))
        else:
            length = rng.randint(minimum, maximum)
        return min(max(length, minimum), maximum)

    def tags(self, least=0):
        rng = self.rng
        count = max(rng.choice((0, 0, 1, 1, 2)), least)
        tpids = (packets.TPID_STAG, packets.TPID_CTAG) if count == 2 else (packets.TPID_CTAG,)
        return [(tpids[i], rng.randint(0, 7), rng.randint(1, 4000)) for i in range(count)]

    def shape(self, port):
        """Tags, DSCP and IP version of a RoCEv2 frame whose received priority is never the parked one, and in a
        stalled phase a lossy one without ECN."""
        rng = self.rng
        prio = rng.choice(self.phase_prios[port]) if self.mode else rng.randrange(PARKED)
        trust = self.trust_dscp[port]
        tags = self.tags(least=0 if trust or prio == 0 else 1)
        dscp = 8 * prio + rng.randrange(8) if trust else rng.randrange(64)
        if tags:
            tpid, _, vid = tags[0]
            tags[0] = (tpid, rng.randrange(PARKED) if trust else prio, vid)
        if self.mode:
            return tags, dscp, rng.choice((4, 6)), 0
        return tags, dscp, rng.choice((4, 6)), 3 if rng.random() < 0.1 else 0

    def roce(self, port, qpn, opcode, length=None, least=0, bad_icrc=False):
        tags, dscp, ipv, ecn = self.shape(port)
        base = max(roce_base(opcode, ipv, len(tags)), 60, least)
        top = self.max_frame[port] - 4
        if length is None:
            length = self.cap_length(port, base) if self.mode == "cap" else self.length(base, top)
        self.psn += 1
        return roce_frame(qpn, opcode, min(max(length, base), top), self.psn, ipv, tags, ecn, dscp, bad_icrc)

    def read_response(self, port, kind):
        """A READ response whose carve check has one outcome, or None. Where the window is exact, its size is
        often aimed at the carve's edge."""
        rng = self.rng
        test = self.test
        figures = self.figures
        carve = test.active_carve(port)
        low, high = test.carve_window(port)
        least = 70 if kind == "read_limited" else 0
        opcode = rng.choice(READ_OPCODES)
        tags, dscp, ipv, ecn = self.shape(port)
        base = max(roce_base(opcode, ipv, len(tags)), 60, least)
        top = min(self.max_frame[port] - 4, base + READ_PAYLOAD_MAX)
        smallest = ceil_div(base + 4, 64)
        largest = (top + 4) // 64
        target = None
        aim = rng.random()
        if carve and low == high and aim < 0.45:
            target = carve - high + (0 if aim < 0.3 else 1)
        elif carve and aim < 0.7:
            target = rng.randint(smallest, max(carve - high, smallest))
        if target is not None and smallest <= target <= largest:
            length = 64 * target - 4 - rng.randint(0, 63)
        else:
            target = None
            length = self.length(base, top)
        length = min(max(length, base), top)
        self.psn += 1
        psn = self.psn

        def build(qpn):
            return roce_frame(qpn, opcode, length, psn, ipv, tags, ecn, dscp, kind == "read_bad_icrc")

        cells = charge_of(build(QPNS_PLAIN[0]))
        if not carve:
            figures["carve off"] += 1
        else:
            fits = high + cells <= carve
            if not fits and low + cells <= carve:
                figures["either way"] += 1
                return None
            if low == high and high + cells == carve:
                figures["exact fit"] += 1
            elif low == high and high + cells == carve + 1:
                figures["one over"] += 1
            elif target is not None and fits:
                figures["aimed fit"] += 1
            if low > carve:
                figures["over the carve"] += 1
            figures["certain admit" if fits else "certain miss"] += 1

        # a parked packet that misses the carve would hold pool cells until the next release, so most go elsewhere
        if kind == "read_limited":
            qpn = QPN_LIMITED
        elif rng.random() < self.park_share and (carve and high + cells <= carve or rng.random() < 0.2):
            qpn = QPN_PARKED
        else:
            qpn = rng.choice(QPNS_PLAIN + tuple(qpn for qpn, _ in QPNS_OVERRIDE))
        return build(qpn), cells

    def draw(self, port):
        rng = self.rng
        test = self.test
        kind = rng.choices(self.names, self.weights)[0]
        if kind in READ_KINDS and (test.frozen or rng.random() > self.read_share):
            if test.frozen:
                self.figures["frozen"] += 1
            kind = "roce"
        self.index += 1
        fcs_error = False
        max_frame = self.max_frame[port]
        cells = None
        if kind in READ_KINDS:
            drawn = self.read_response(port, kind)
            if drawn is None:
                kind = "read_either_way"
                frame = self.roce(port, rng.choice(QPNS_PLAIN), 0x04)
            else:
                frame, cells = drawn
                fcs_error = kind == "read_fcs"
        elif kind == "read_unknown_qp":
            frame = self.roce(port, UNKNOWN_QPN, rng.choice(READ_OPCODES))
        elif kind == "roce":
            frame = self.roce(port, rng.choice(QPNS_PLAIN), rng.choice(ORDINARY_OPCODES))
        elif kind == "roce_override":
            frame = self.roce(port, rng.choice(QPNS_OVERRIDE)[0], rng.choice(ORDINARY_OPCODES))
        elif kind == "roce_limited":
            frame = self.roce(port, QPN_LIMITED, rng.choice(ORDINARY_OPCODES), least=70)
        elif kind == "near_opcode":
            frame = self.roce(port, rng.choice(QPNS_PLAIN), rng.choice(NEAR_OPCODES))
        elif kind == "bad_icrc":
            frame = self.roce(port, rng.choice(QPNS_PLAIN), 0x04, bad_icrc=True)
        elif kind == "unknown_qp":
            frame = self.roce(port, UNKNOWN_QPN, 0x04)
        elif kind == "udp":
            tags = self.tags()
            ipv = rng.choice((4, 6))
            minimum = max(len(packets.udp_ip(ipv=ipv, tags=tags)), 60)
            frame = packets.udp_sized(self.length(minimum, max_frame - 4), ipv=ipv, tags=tags, seed=self.index)
        else:
            frame = packets.raw_l2(self.length(60, max_frame - 4), tags=self.tags(), seed=self.index)
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        record = wire_record(packets.with_fcs(frame), port, fcs_error=fcs_error)
        record.kind = kind
        record.cells = cells
        return record

    # stalled phases
    def cap_length(self, port, base):
        rng = self.rng
        top = max(min(self.max_frame[port] - 4, CAP_FRAME), base)
        if self.test.cap_near() and rng.random() < 0.6:
            return max(base, rng.randint(61, 70))
        return rng.randint(max(base, top - 400), top)

    def stalled_read(self, port, kind):
        """A READ response whose carve check has one outcome, or None. In an exhaust phase it always fits."""
        rng = self.rng
        test = self.test
        figures = self.stalled_figures
        carve = test.active_carve(port)
        low, high = test.carve_window(port)
        opcode = rng.choice(READ_OPCODES)
        tags, dscp, ipv, ecn = self.shape(port)
        base = max(roce_base(opcode, ipv, len(tags)), 60, 70 if kind == "read_limited" else 0)
        top = min(self.max_frame[port] - 4, base + READ_PAYLOAD_MAX)
        if self.mode == "cap":
            top = max(min(top, CAP_FRAME), base)
        smallest = ceil_div(base + 4, 64)
        largest = (top + 4) // 64
        room = carve - high
        fit = self.mode == "exhaust" or port != self.pool_port and self.mode != "cap" or rng.random() < 0.35
        if fit:
            if room < smallest:
                figures["no room"] += 1
                return None
            target = room if rng.random() < 0.3 else rng.randint(smallest, min(room, largest))
        else:
            start = max(carve - low + 1, smallest)
            if start > largest:
                return None
            target = rng.randint(start, min(largest, start + rng.choice((0, 3, 40, largest))))
        length = min(max(64 * target - 4 - rng.randint(0, 63), base), top)
        qpn = QPN_LIMITED if kind == "read_limited" else rng.choice(QPNS_PLAIN + tuple(q for q, _ in QPNS_OVERRIDE))
        self.psn += 1
        frame = roce_frame(qpn, opcode, length, self.psn, ipv, tags, ecn, dscp)
        cells = charge_of(frame)
        if high + cells <= carve:
            figures["drawn to fit"] += 1
        elif low + cells > carve:
            figures["drawn to miss"] += 1
        else:
            return None
        if carve and low == high and high + cells in (carve, carve + 1):
            self.figures["exact fit" if high + cells == carve else "one over"] += 1
        return frame, cells

    def other_frame(self, port, kind):
        rng = self.rng
        if kind == "read_unknown_qp":
            return self.roce(port, UNKNOWN_QPN, rng.choice(READ_OPCODES))
        if kind == "roce":
            return self.roce(port, rng.choice(QPNS_PLAIN), rng.choice(ORDINARY_OPCODES))
        if kind == "roce_override":
            return self.roce(port, rng.choice(QPNS_OVERRIDE)[0], rng.choice(ORDINARY_OPCODES))
        if kind == "roce_limited":
            return self.roce(port, QPN_LIMITED, rng.choice(ORDINARY_OPCODES), least=70)
        if kind == "near_opcode":
            return self.roce(port, rng.choice(QPNS_PLAIN), rng.choice(NEAR_OPCODES))
        return self.roce(port, UNKNOWN_QPN, 0x04)

    def draw_stalled(self, port):
        """A frame of a stalled phase. In an exhaust or overrun phase only the pool port sends frames that the
        pool check decides, and the other ports send READ responses that fit their carve."""
        rng = self.rng
        test = self.test
        if not self.phase_prios[port]:
            return None
        pool_port = self.mode == "cap" or port == self.pool_port
        if not pool_port:
            if test.frozen or test.active_carve(port) <= test.carve_window(port)[1]:
                return None
            kind = "read"
        else:
            names, weights = zip(*STALLED_KINDS[self.mode])
            kind = rng.choices(names, weights)[0]
        drawn = None
        if kind in ("read", "read_limited"):
            if test.frozen:
                self.stalled_figures["frozen"] += 1
            else:
                drawn = self.stalled_read(port, kind)
            if drawn is None and not pool_port:
                return None
            if drawn is None:
                kind = "roce"
        frame, cells = drawn or (self.other_frame(port, kind), None)
        self.index += 1
        kind = f"{self.mode} {kind}"
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        record = wire_record(packets.with_fcs(frame), port)
        record.kind = kind
        record.cells = cells
        return record

    def filler_record(self, port, prio):
        """A SEND charged HOST_STAGE cells, received at prio."""
        trust = self.trust_dscp[port]
        tags = [] if trust or prio == 0 else [(packets.TPID_CTAG, prio, self.rng.randint(1, 4000))]
        self.psn += 1
        frame = roce_frame(QPNS_PLAIN[0], 0x04, FILLER_BYTES, self.psn, 4, tags, 0, 8 * prio if trust else 0)
        record = wire_record(packets.with_fcs(frame), port)
        record.kind = "filler"
        record.cells = None
        self.kinds["filler"] = self.kinds.get("filler", 0) + 1
        return record


class CapDecision:
    """A frame of the cap phase whose cap check may go either way, admitted by the model until the host or the
    drop counters show the outcome taken."""

    def __init__(self, record, charge, low, earlier):
        self.record = record
        self.outcome = record.outcome
        self.charge = charge
        self.low = low
        self.earlier = earlier
        self.admitted = None


class CarveEnv(PortsEnv):
    """Both builds with the carved packets the block cannot have released, and the failed carved frames whose
    rollback may not have reached the carve yet."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.test = None
        self.failed_carved = []

    def _model_receive(self, record):
        test = self.test
        model = self.model
        stats = model.port_stats[record.port]
        misses = stats["CARVE_MISS"]
        mode = getattr(record, "mode", None)
        low = test.cap_either_way(record) if mode == "cap" else None
        if low is None:
            self._receive_carved(record)
        else:
            model.charged_total -= FORCED
            try:
                self._receive_carved(record)
            finally:
                model.charged_total += FORCED
        outcome = record.outcome
        outcome.missed = stats["CARVE_MISS"] != misses
        outcome.decision = None
        if mode is not None:
            test.stalled_outcome(record, low)

    def _receive_carved(self, record):
        super()._model_receive(record)
        outcome = record.outcome
        outcome.parked_safe = False
        cells = getattr(record, "cells", None)
        if cells is not None and outcome.admitted and outcome.charge != cells:
            self.error(f"port {record.port}: a READ response drawn as {cells} cells is charged {outcome.charge} by "
                       "the model")
        if not outcome.carved:
            return
        test = self.test
        test.carved[record.port] += 1
        if outcome.forwarded:
            outcome.parked_safe = test.parked and outcome.meta.qprio == PARKED
            if outcome.parked_safe:
                test.parked_carved += 1
        else:
            self.failed_carved.append((record.port, outcome.charge, record))

    def _host_packet(self, frame):
        test = self.test
        meta = Meta.unpack(frame.tuser[0], 0)
        if test.parked and meta.qprio == PARKED:
            self.error(f"a packet of port {meta.port} with PSN {meta.psn} left the parked priority after its quantum "
                       f"was set to 0")
        if test.unresolved:
            lanes = len(frame.tdata)
            meta = Meta.unpack(frame.tuser[0], frame.tuser[lanes - HOST_BYTES])
            data = bytes(frame.tdata[i] for i in range(lanes) if frame.tkeep[i])
            body = data[:meta.length] if meta.telem else data
            queue = self.expected.get((meta.port, meta.qprio))
            while queue and queue[0].decision is not None and queue[0].decision.admitted is None:
                if queue[0].data == body and queue[0].meta == meta:
                    test.resolve(queue[0], True)
                    break
                test.resolve(queue.popleft(), False)
        super()._host_packet(frame)

    def rollback_pending(self, port):
        now = self.edge_index()
        pending = 0
        kept = []
        for entry in self.failed_carved:
            _, cells, record = entry
            if record.end_cycle is not None and now > record.end_cycle + DECISION_CYCLES[self.num_ports] + \
                    ROLLBACK_CYCLES:
                continue
            kept.append(entry)
            if entry[0] == port:
                pending += cells
        self.failed_carved = kept
        return pending


class RandomCarve:
    """One seeded run: phases of mixed traffic, host stalls that fill the carve and quiet points at which the
    carve and pool counters are read, with CARVE written and committed in mid-traffic."""

    def __init__(self, dut):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED
        self.rng = random.Random(self.seed)
        self.env = CarveEnv(dut, self.seed)
        env = self.env
        env.test = self
        self.num_ports = env.num_ports
        self.parked = False
        self.frozen = False
        self.carved = [0] * self.num_ports
        self.parked_carved = 0
        self.sources = Sources(self, random.Random(self.seed + 1))
        self.phase = "quiet"
        self.host_stall = False
        self.phase_counts = {name: 0 for name, _ in PHASES}
        self.commits = {"raise": 0, "lower": 0, "clear": 0, "shadow only": 0, "lowered below use": 0}
        self.quiet_checks = 0
        self.parks = 0
        self.peak_used = [0] * self.num_ports
        self.start = None
        self.stop = None
        self.stalled = False
        self.cap_at = None
        self.cap_runs = 0
        self.cap_done = False
        self.cap_held = 0
        self.reorder = 0
        self.cap_log = []
        self.cap_frames = []
        self.cap_charged = None
        self.cap_model_charged = 0
        self.read_ahead = 0
        self.unresolved = []
        self.optional_charge = 0
        self.optional_carve = [0] * self.num_ports
        self.outcomes = dict.fromkeys((
            "ordinary pool drops", "carved while the pool drops", "missed and dropped for the pool",
            "missed and dropped for the QP limit", "missed and admitted", "cap drops", "READ cap drops",
            "either way at the cap", "either way admitted", "either way dropped"), 0)
        self.stalled_pool_drops = 0
        env.host.set_pause_generator(self._host_ready(random.Random(self.seed + 2)))

    def _host_ready(self, rng):
        mixed = mixed_ready(rng)
        while True:
            if self.phase == "mixed":
                yield next(mixed)
            else:
                yield self.host_stall

    # carve state
    def active_carve(self, port):
        return self.env.model.port_cfg(port, regs.P_CARVE)

    def carve_window(self, port):
        env = self.env
        high = carve_used(env.model, port) + env.rollback_pending(port)
        if self.stalled:
            return high - self.optional_carve[port], high
        low = 0
        if self.parked:
            low = sum(outcome.charge for outcome in env.expected.get((port, PARKED), ()) if outcome.parked_safe)
        return low, high

    def pending_served(self):
        """Packets expected on scheduling queues that the host is served from."""
        return sum(len(queue) for (port, prio), queue in self.env.expected.items()
                   if not (self.parked and prio == PARKED))

    # cap phase decisions
    def cap_near(self):
        return self.env.model.charged_total - self.read_ahead + self.reorder + self.cap_held + 600 > CAP_LIMIT

    def cap_either_way(self, record):
        """The model's charged cells without the undecided frames when the frame's cap check can go either
        way, else None. Frames of other ports whose decisions may fall on the other side of this one count in
        reorder, and the held cells the cap adds are at most cap_held."""
        cells = charge_of(record.wire[:-4])
        high = self.env.model.charged_total - self.read_ahead
        low = high - self.optional_charge
        if high + self.reorder + self.cap_held + cells <= CAP_LIMIT or low - self.reorder + cells > CAP_LIMIT:
            return None
        return low

    def stalled_outcome(self, record, low):
        env = self.env
        outcome = record.outcome
        kind = record.kind.split()[-1]
        read = kind in ("read", "read_limited")
        if record.mode == "exhaust" and read and not outcome.carved:
            env.error(f"port {record.port}: a READ response drawn to fit the carve in an exhaust phase was not "
                      "carved by the model")
        if record.mode == "cap":
            self.cap_frames.append(record)
        if low is not None and outcome.forwarded:
            entry = CapDecision(record, outcome.charge, low, list(self.unresolved))
            outcome.decision = entry
            self.cap_log.append(entry)
            self.unresolved.append(entry)
            self.optional_charge += outcome.charge
            if outcome.carved:
                self.optional_carve[record.port] += outcome.charge
            self.outcomes["either way at the cap"] += 1
            if self.optional_charge > CAP_LIMIT - self.cap_log[0].low + CAP_OVER:
                self.cap_done = True
            return
        self.count_outcome(outcome, read, outcome.reason)

    def count_outcome(self, outcome, read, reason):
        outcomes = self.outcomes
        if reason == "POOL":
            self.stalled_pool_drops += 1
            outcomes["missed and dropped for the pool" if outcome.missed else "ordinary pool drops"] += 1
        elif reason == "QPLIMIT" and outcome.missed:
            outcomes["missed and dropped for the QP limit"] += 1
        elif reason == "CAP":
            outcomes["READ cap drops" if read else "cap drops"] += 1
        elif outcome.forwarded and outcome.missed:
            outcomes["missed and admitted"] += 1
        elif outcome.carved and self.stalled_pool_drops:
            outcomes["carved while the pool drops"] += 1

    def resolve(self, outcome, admitted):
        """Takes the outcome the block gave a frame whose cap check could go either way. A frame the block
        dropped is taken out of the model and counted as the cap drop it was."""
        model = self.env.model
        entry = outcome.decision
        entry.admitted = admitted
        self.unresolved.remove(entry)
        self.optional_charge -= entry.charge
        meta = outcome.meta
        if outcome.carved:
            self.optional_carve[meta.port] -= entry.charge
        if admitted:
            self.outcomes["either way admitted"] += 1
            self.count_outcome(outcome, False, outcome.reason)
            return
        self.outcomes["either way dropped"] += 1
        model.undo_admission(outcome)
        model.telem.depths.withdrawn(outcome)
        model.drop_stats[8 * meta.port + meta.aprio]["CAP"] += 1
        if outcome.missed:
            model.port_stats[meta.port]["CARVE_MISS"] -= 1
        if outcome.carved:
            self.carved[meta.port] -= 1
        self.count_outcome(outcome, meta.opcode in READ_OPCODES, "CAP")

    async def resolve_tails(self):
        """Undecided frames left when the host has read all else were dropped, when the cap drop counter of
        their accounting queue says so."""
        env = self.env
        model = env.model
        tails = {}
        for (port, prio), queue in env.expected.items():
            if not (self.parked and prio == PARKED):
                for outcome in queue:
                    tails.setdefault(8 * port + outcome.meta.aprio, []).append((queue, outcome))
        for qid, entries in tails.items():
            seen = await env.read64(regs.drop_stat(qid, "CAP"))
            dropped = seen - model.drop_stats[qid]["CAP"]
            if 0 <= dropped < len(entries):
                continue
            if dropped != len(entries):
                env.error(f"queue {qid}: CAP {seen} after the drain, model {model.drop_stats[qid]['CAP']} with "
                          f"only {len(entries)} frames whose cap check could go either way")
            for queue, outcome in entries:
                queue.remove(outcome)
                self.resolve(outcome, False)

    def only_undecided_left(self):
        return all(outcome.decision is not None and outcome.decision.admitted is None
                   for (port, prio), queue in self.env.expected.items()
                   if not (self.parked and prio == PARKED) for outcome in queue)

    def check_cap_decisions(self):
        """Every either-way decision of the cap phase against the cap, with the admissions taken before it."""
        env = self.env
        for index, entry in enumerate(self.cap_log):
            meta = entry.outcome.meta
            label = (f"cap phase frame {index} (port {meta.port}, PSN {meta.psn}, {entry.charge} cells, first beat "
                     f"in cycle {entry.record.start_cycle})")
            if entry.admitted is None:
                env.error(f"{label}: neither delivered nor counted as a cap drop")
                continue
            charged = entry.low + sum(earlier.charge for earlier in entry.earlier if earlier.admitted)
            wrong = None
            if entry.admitted and charged - self.reorder + entry.charge > CAP_LIMIT:
                wrong = f"admitted with at least {charged - self.reorder} cells charged"
            if not entry.admitted and charged + self.reorder + self.cap_held + entry.charge <= CAP_LIMIT:
                most = charged + self.reorder + self.cap_held
                wrong = f"dropped by the cap with at most {most} cells charged or held"
            if wrong:
                env.error(f"{label}: {wrong}")
                self.log_neighbours(entry.record)
        charged = self.cap_model_charged - self.read_ahead - sum(entry.charge for entry in self.cap_log
                                                                 if entry.admitted is False)
        if self.cap_charged != charged:
            env.error(f"end of the cap phase, host stalled: CHARGED {self.cap_charged}, {charged} by the model with "
                      f"the outcomes taken and {self.read_ahead} cells read ahead")
        self.cap_log = []
        self.cap_frames = []

    def log_neighbours(self, record):
        position = self.cap_frames.index(record)
        for other in self.cap_frames[max(position - 4, 0):position + 1]:
            outcome = other.outcome
            state = outcome.reason
            if outcome.decision is not None:
                state = "admitted" if outcome.decision.admitted else "CAP"
            self.env.log.info("  port %d, beats in cycles %s to %s, %d cells, %s", other.port, other.start_cycle,
                              other.end_cycle, charge_of(other.wire[:-4]), state)

    # setup
    async def configure(self):
        env = self.env
        rng = self.rng
        sources = self.sources
        strict = rng.choice((0, 0x40, 0x60, rng.randint(0, 255))) & ~(1 << PARKED)
        await env.bring_up(ports=0, shared_pool=SHARED_POOL, alpha=ALPHA, floor=FLOOR,
                           global_regs={regs.CNP_INTERVAL: CNP_INTERVAL, regs.STRICT_MASK: strict})
        for prio in range(8):
            quantum = 0 if prio == PARKED else rng.choice((256, 1024, 2048, 9216))
            await env.write(regs.DRR_QUANTUM + 4 * prio, quantum)
        self.parked = True
        lossless = []
        carves = []
        for port in range(self.num_ports):
            sources.trust_dscp[port] = rng.random() < 0.4
            sources.max_frame[port] = rng.choice((1522, 2048, 4096, 9216, 9216))
            sources.default_prio[port] = rng.randrange(PARKED)
            lossless.append(rng.choice((0, 0x18, 0x41, rng.randint(0, 255))))
            carves.append(rng.choice(CARVE_CHOICES[self.num_ports][1:]))
            sources.lossy[port] = [prio for prio in range(PARKED) if not lossless[-1] >> prio & 1]
            cfg = int(sources.trust_dscp[port]) | (sources.default_prio[port] << 1) | (lossless[-1] << 8)
            await env.write(regs.port_reg(port, regs.P_CFG), cfg)
            await env.write(regs.port_reg(port, regs.P_MAX_FRAME), sources.max_frame[port])
            await env.write(regs.port_reg(port, regs.P_CARVE), carves[-1])
        await env.write(regs.COMMIT, 1)
        for qpn in QPNS_PLAIN:
            await env.qp_install(qpn)
        for qpn, prio in QPNS_OVERRIDE:
            await env.qp_install(qpn, ovr_en=True, ovr_prio=prio)
        await env.qp_install(QPN_PARKED, ovr_en=True, ovr_prio=PARKED)
        await env.qp_install(QPN_LIMITED, limit=1)
        await env.enable_ports((1 << self.num_ports) - 1)
        env.log.info("STRICT_MASK 0x%02x, priority %d parked; by port TRUST_DSCP %s, DEFAULT_PRIO %s, MAX_FRAME %s, "
                     "LOSSLESS %s, CARVE %s", strict, PARKED, sources.trust_dscp, sources.default_prio,
                     sources.max_frame, [hex(value) for value in lossless], carves)

    # phases
    async def wait_quiet_mac(self):
        self.sources.on = False
        while self.env.driver.busy():
            await RisingEdge(self.dut.clk)

    async def drain_served(self):
        env = self.env
        seen = env.received
        since = env.edge_index()
        while self.pending_served():
            await ClockCycles(self.dut.clk, 16)
            if env.received != seen:
                seen = env.received
                since = env.edge_index()
            elif self.unresolved and env.edge_index() - since > TAIL_WAIT and self.only_undecided_left():
                await self.resolve_tails()
                since = env.edge_index()
            elif env.edge_index() - since > DRAIN_QUIET:
                env.error(f"{self.pending_served()} packets still expected after {DRAIN_QUIET} cycles without a "
                          f"delivery in a drain")
                return

    async def check_counts(self, label, read_ahead=0):
        """CARVE_USED of every port, SHARED_USED, CHARGED and every counter against the model, with the MAC
        quiet and every packet delivered that the host can be served."""
        env = self.env
        model = env.model
        addrs = [(f"port {port} CARVE_USED", regs.port_reg(port, regs.P_CARVE_USED)) for port in range(self.num_ports)]
        addrs += [("SHARED_USED", regs.SHARED_USED), ("CHARGED", regs.CHARGED)]
        for name, addr in addrs:
            seen = await env.read(addr)
            expected = model.status_register(addr) - (read_ahead if addr == regs.CHARGED else 0)
            if seen != expected:
                env.error(f"{label}: {name} {seen}, model {expected}")
        await env.check_counters()
        self.quiet_checks += 1

    async def quiet(self):
        """The MAC stops and the host drains all but the parked packets; then the counts are read. The parked
        priority is released or parked again at some of these points."""
        env = self.env
        rng = self.rng
        self.host_stall = False
        await self.wait_quiet_mac()
        await ClockCycles(self.dut.clk, DECISION_CYCLES[self.num_ports] + ROLLBACK_CYCLES)
        await self.drain_served()
        await ClockCycles(self.dut.clk, 200)
        for port in range(self.num_ports):
            self.peak_used[port] = max(self.peak_used[port], carve_used(env.model, port))
        await self.check_counts(f"quiet point at cycle {env.edge_index()}")
        if self.parked and rng.random() < 0.6:
            self.parked = False
            await env.write(regs.DRR_QUANTUM + 4 * PARKED, PARKED_QUANTUM)
            await self.drain_served()
            self.parks += 1
        elif not self.parked and rng.random() < 0.9:
            await self.drain_served()
            await ClockCycles(self.dut.clk, 200)
            await env.write(regs.DRR_QUANTUM + 4 * PARKED, 0)
            self.parked = True

    async def stalled_phase(self, mode):
        """The host stops reading after a quiet point. In an exhaust or overrun phase one port meets a small
        shared pool, and in the cap phase every port sends into a pool larger than the buffer until the cap
        drops frames."""
        env = self.env
        rng = self.rng
        sources = self.sources
        if not any(sources.lossy):
            return
        if self.phase != "quiet":
            self.phase = "quiet"
            await self.quiet()

        # an empty carve, so that READ responses fit while the pool drops
        if self.parked:
            self.parked = False
            await env.write(regs.DRR_QUANTUM + 4 * PARKED, PARKED_QUANTUM)
            await self.drain_served()
            self.parks += 1
        self.host_stall = True
        self.stalled = True
        self.stalled_pool_drops = 0
        self.phase = mode
        await self.fill_host_stage()
        ports = [port for port in range(self.num_ports) if sources.phase_prios[port]]
        if mode == "cap":
            pool = CAP_POOL
            self.cap_runs += 1
            self.cap_done = False
            self.cap_held = 2 * self.num_ports * ceil_div(max(sources.max_frame), 64)
            # The specification gives no latency from the MAC to a header event, so the last three frames of
            # every other port are taken to be decided on either side of a frame.
            self.reorder = (self.num_ports - 1) * CAP_REORDER_FRAMES * ceil_div(CAP_FRAME + 4, 64)
            cycles = CAP_CYCLES
        else:
            pool = env.model.shared_total + rng.randint(*STALLED_POOL[self.num_ports])
            sources.pool_port = rng.choice(ports)
            cycles = rng.randint(*STALLED_CYCLES[self.num_ports])
        await env.write(regs.SHARED_POOL, pool)
        await env.write(regs.COMMIT, 1)
        env.log.info("cycle %d: %s phase, SHARED_POOL %d, pool port %s", env.edge_index(), mode, pool,
                     "all" if mode == "cap" else sources.pool_port)
        sources.mode = mode
        sources.on = True
        end = env.edge_index() + cycles
        while env.edge_index() < end and not (mode == "cap" and self.cap_done):
            await ClockCycles(self.dut.clk, 64)
        if mode == "cap" and not self.cap_done:
            env.log.info("cap phase ended after %d cycles with %d cells of either-way frames", cycles,
                         self.optional_charge)
        await self.wait_quiet_mac()
        await ClockCycles(self.dut.clk, DECISION_CYCLES[self.num_ports] + ROLLBACK_CYCLES)
        sources.mode = None
        if mode == "cap":
            self.cap_charged = await env.read(regs.CHARGED)
            self.cap_model_charged = env.model.charged_total
        else:
            await self.check_counts(f"end of the {mode} phase at cycle {env.edge_index()}, host stalled",
                                    self.read_ahead)
        await env.write(regs.SHARED_POOL, SHARED_POOL)
        await env.write(regs.COMMIT, 1)

        # the quiet point drains, and decides the frames left either way
        self.stalled = False
        self.phase = "quiet"
        await self.quiet()
        if mode == "cap":
            self.check_cap_decisions()
            self.reorder = 0
            self.cap_held = 0
        self.read_ahead = 0
        sources.phase_prios = sources.lossy

    async def fill_host_stage(self):
        """Sends the filler with the host stalled and reads how much of it the host output took. The filler's
        priority is kept out of the phase's traffic on its port."""
        env = self.env
        rng = self.rng
        sources = self.sources
        port = rng.randrange(self.num_ports)
        lossless = [prio for prio in range(PARKED) if prio not in sources.lossy[port]]
        prio = rng.choice(lossless or sources.lossy[port])
        sources.phase_prios = [[other for other in prios if port != index or other != prio]
                               for index, prios in enumerate(sources.lossy)]
        record = sources.filler_record(port, prio)
        sources.filler[port] = record
        while record.end_cycle is None:
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, DECISION_CYCLES[self.num_ports] + 200)
        if record.outcome.charge != HOST_STAGE or not record.outcome.forwarded:
            env.error(f"filler on port {port} charged {record.outcome.charge} cells by the model")
        self.read_ahead = env.model.charged_total - await env.read(regs.CHARGED)
        if not 0 <= self.read_ahead <= HOST_STAGE:
            env.error(f"with the host stalled behind the filler, CHARGED is {self.read_ahead} below the model")
            self.read_ahead = 0

    async def phases(self):
        env = self.env
        rng = self.rng
        while env.edge_index() < self.stop:
            phase = rng.choices([name for name, _ in PHASES], [weight for _, weight in PHASES])[0]
            if not self.cap_runs and env.edge_index() >= self.cap_at:
                phase = "cap"
            elapsed = (env.edge_index() - self.start) / CYCLES[self.num_ports]
            for name, share in STALLED_BY:
                if not self.phase_counts.get(name) and elapsed >= share:
                    phase = name
            self.phase_counts[phase] = self.phase_counts.get(phase, 0) + 1
            if phase in STALLED_KINDS:
                await self.stalled_phase(phase)
                continue
            if phase == "quiet":
                self.phase = "quiet"
                await self.quiet()
                continue
            self.phase = phase
            self.host_stall = phase == "fill"
            self.sources.read_share = 1.0 if phase == "fill" else rng.choice((0.3, 0.7, 1.0))
            self.sources.park_share = 0.8 if phase == "fill" else 0.2
            self.sources.on = True
            await ClockCycles(self.dut.clk, rng.randint(*(FILL_CYCLES if phase == "fill" else MIXED_CYCLES)))
        self.phase = "quiet"
        await self.quiet()

    async def commits_in_traffic(self):
        """CARVE writes of one or two ports, committed with READ responses held back until every decision
        under the old set is made. Some writes stay in the shadow until a later COMMIT."""
        env = self.env
        rng = self.rng
        clk = self.dut.clk
        choices = CARVE_CHOICES[self.num_ports]
        while env.edge_index() < self.stop:
            await ClockCycles(clk, rng.randint(*COMMIT_PERIOD))
            ports = rng.sample(range(self.num_ports), min(self.num_ports, rng.choice((1, 1, 2))))
            shadow_only = rng.random() < 0.15
            if not shadow_only:
                self.frozen = True
                start = env.edge_index()
                while any(port.frame is not None and getattr(port.frame, "drawn", start) <= start
                          for port in env.driver.ports):
                    await RisingEdge(clk)
                await ClockCycles(clk, DECISION_CYCLES[self.num_ports])
            for port in ports:
                old = self.active_carve(port)
                used = carve_used(env.model, port)
                value = rng.choice([choice for choice in choices if choice != old] or [0])
                action = "clear" if value == 0 else "raise" if value > old else "lower"
                await env.write(regs.port_reg(port, regs.P_CARVE), value)
                if shadow_only:
                    self.commits["shadow only"] += 1
                    env.log.info("cycle %d: CARVE of port %d written %d, left in the shadow", env.edge_index(),
                                 port, value)
                    continue
                self.commits[action] += 1
                if used > value:
                    self.commits["lowered below use"] += 1
                env.log.info("cycle %d: CARVE of port %d %s from %d to %d with %d cells carved", env.edge_index(),
                             port, action, old, value, used)
            if not shadow_only:
                await env.write(regs.COMMIT, 1)
                self.frozen = False

    # figures
    def stimulus_figures(self):
        model = self.env.model
        queues = range(8 * self.num_ports)
        return {
            "packets": self.env.received,
            "carved": self.carved,
            "pool drops": sum(model.drop_stats[qid]["POOL"] for qid in queues),
            "cap drops": sum(model.drop_stats[qid]["CAP"] for qid in queues),
            "stalled phases": self.outcomes,
            "stalled READ responses": self.sources.stalled_figures,
            "carved and parked": self.parked_carved,
            "CARVE_ADMIT": [model.port_stats[port]["CARVE_ADMIT"] for port in range(self.num_ports)],
            "CARVE_MISS": [model.port_stats[port]["CARVE_MISS"] for port in range(self.num_ports)],
            "largest carve use at a quiet point": self.peak_used,
            "READ responses": self.sources.figures,
            "commits": self.commits,
            "quiet checks": self.quiet_checks,
            "releases of the parked priority": self.parks,
            "phases": self.phase_counts,
            "frames by kind": dict(sorted(self.sources.kinds.items())),
        }

    async def run(self):
        env = self.env
        cycles = CYCLES[self.num_ports]
        env.log.info("seed %d (COCOTB_RANDOM_SEED %s), %d cycles of stimulus on %d ports", self.seed,
                     os.environ.get("COCOTB_RANDOM_SEED", "unset"), cycles, self.num_ports)
        await self.configure()
        self.start = env.edge_index()
        self.stop = self.start + cycles
        self.cap_at = env.edge_index() + int(cycles * self.rng.uniform(0.2, 0.5))
        commits = cocotb.start_soon(self.commits_in_traffic())
        await self.phases()
        await commits
        if self.parked:
            self.parked = False
            await env.write(regs.DRR_QUANTUM + 4 * PARKED, PARKED_QUANTUM)
        try:
            await env.finish_ports(qpns=QPNS_INSTALLED)
            await self.check_counts("end of run")
        finally:
            figures = self.stimulus_figures()
            env.log.info("stimulus: %s", figures)
        reads = figures["READ responses"]
        wanted = {"exact fit": reads["exact fit"], "one over": reads["one over"],
                  "certain miss": reads["certain miss"], "carved and parked": figures["carved and parked"],
                  "CARVE_MISS": sum(figures["CARVE_MISS"]), "CARVE_ADMIT": sum(figures["CARVE_ADMIT"]),
                  "raise": self.commits["raise"], "lower": self.commits["lower"], "clear": self.commits["clear"]}
        for name in ("ordinary pool drops", "carved while the pool drops", "missed and dropped for the pool",
                     "missed and dropped for the QP limit", "missed and admitted", "cap drops", "READ cap drops",
                     "either way admitted", "either way dropped"):
            wanted[name] = self.outcomes[name]
        for name, count in wanted.items():
            if not count:
                env.error(f"the run gave no case of the kind '{name}'")
        env.check()


@cocotb.test()
async def carve_random(dut):
    """Random READ responses among every other frame kind on every port, host stalls and CARVE commits, every
    packet, counter and carve count checked."""
    test = RandomCarve(dut)
    await watchdog(test.run(), CYCLES[test.num_ports] + 200000)
