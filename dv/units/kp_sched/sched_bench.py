"""Stand-ins for the queue link, the cell buffer, the admission counters and the register block around
the scheduler, and the host.

The banks hold one read request, which fires in a later cycle unless a write takes its bank, and return
its cell from three to five cycles after it fires. The dequeue depth stage samples the whole occupancy of
the packet's queue in the cycle after its first cell fires, so the bench drives that count then to give
the depth it chose for the packet, and the ingress port's enable in the cycle of the fire to give its
trailer flag.
"""

import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from sched_model import CELL_BYTES, FCS_BYTES, PRIOS, ArbiterModel, ce_rewrite, host_beats, load_fields, trailer
from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
DEPTH_MAX = (1 << 14) - 1
CNT_MAX = (1 << 15) - 1
# the depth entry is in the formatter's queue three cycles after the fire, which holds four entries
READ_LATENCY_MIN = 3
READ_LATENCY_MAX = 5
WALKER_CELLS = 24
F = load_fields("kp_params.vh", "kp_records.vh")


@dataclass
class Packet:
    qid: int
    frame: bytes
    meta: int
    ipv: int = 0
    l3off: int = 0
    ecc: list = field(default_factory=list)
    seq: int = 0
    telem: int = 0
    enq_depth: int = 0
    deq_depth: int = 0

    @property
    def cells(self):
        return (len(self.frame) + CELL_BYTES - 1) // CELL_BYTES

    @property
    def length(self):
        return len(self.frame) - FCS_BYTES

    def expected_bytes(self):
        body = self.frame[:-FCS_BYTES]
        if (self.meta >> F["KP_HM_MARK"]) & 1:
            body = ce_rewrite(body, self.ipv, self.l3off, F)
        if self.telem:
            body += trailer(self.enq_depth, self.deq_depth)
        return body


@dataclass
class Config:
    cycles: int = 20000
    deq_ready_rate: float = 1.0
    rd_ready_rate: float = 1.0
    host_pattern: str = "always"
    done_latency: tuple = (1, 3)
    buf_latency: int = 4
    buf_jitter: float = 0.0
    ecc_rate: float = 0.0
    strict_mask: int = 0
    quanta: tuple = (2048,) * PRIOS
    check_model: bool = True
    ready_gap: bool = False
    telem_rate: float = 0.0


class SchedBench:
    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.num_ports = int(dut.NUM_PORTS.value)
        self.nq = self.num_ports * PRIOS
        self.queues = [deque() for _ in range(self.nq)]
        self.snapshot = 0
        self.done_pipe = deque()
        self.last_done_cycle = -1
        self.walker = deque()
        self.inflight = deque()
        self.last_out_cycle = -1
        self.expected = deque()
        self.delivered = []
        self.served = []
        self.model = ArbiterModel(self.num_ports)
        self.cycle = 0
        self.beats = []
        self.host_beats = 0
        self.host_pkts_ev = 0
        self.stall_left = 0
        self.held = None
        self.seq = 0
        self.deq_cycles = []
        self.read_takes = 0
        self.drr_bytes = [0] * PRIOS
        self.strict_checks = 0
        self.request = None
        self.occupancy_due = None
        self.stamped = 0
        self.read_waits = 0
        assert READ_LATENCY_MIN <= cfg.buf_latency <= READ_LATENCY_MAX

    # setup
    async def start(self):
        d = self.dut
        for name in ("lk_q_nonempty", "lk_deq_ready", "lk_deq_done", "lk_deq_qid", "lk_deq_len",
                     "lk_rd_valid", "lk_rd_side", "bf_rd_ready", "bf_rd_fire", "bf_rd_rl", "bf_out_valid",
                     "bf_out_data", "bf_out_side", "bf_out_ecc_err", "ad_pp_occ_all", "cs_qstopped",
                     "cs_telem_en", "host_tready", "cr_tdata", "cr_tvalid", "qc_cr_ready"):
            getattr(d, name).value = 0
        d.cs_strict_mask.value = self.cfg.strict_mask
        d.cs_drr_quantum.value = sum(q << (16 * p) for p, q in enumerate(self.cfg.quanta))
        d.scan_en.value = 0
        await fall_reset(d.clk, d.rst_n)
        Clock(d.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await ClockCycles(d.clk, 3)
        d.rst_n.value = 1
        await RisingEdge(d.clk)

    def add(self, pkt, telem=None):
        """Queues a packet. Its length field is set from the frame, as the link does, and its
        enable and depths are drawn unless given."""
        pkt.seq = self.seq
        self.seq += 1
        if not pkt.ecc:
            pkt.ecc = [int(random.random() < self.cfg.ecc_rate) for _ in range(pkt.cells)]
        len_mask = ((1 << F["KP_LEN_W"]) - 1) << F["KP_HM_LEN_LSB"]
        pkt.meta = (pkt.meta & ~len_mask) | (pkt.length << F["KP_HM_LEN_LSB"])
        if telem is None:
            pkt.telem = int(random.random() < self.cfg.telem_rate)
            pkt.enq_depth = random.choice((0, 1, DEPTH_MAX, random.getrandbits(14)))
            pkt.deq_depth = random.choice((0, 1, DEPTH_MAX, random.getrandbits(14)))
        else:
            pkt.telem, pkt.enq_depth, pkt.deq_depth = telem
        self.queues[pkt.qid].append(pkt)

    def backlog(self):
        return sum(len(q) for q in self.queues)

    # host readiness
    def host_ready(self):
        pattern = self.cfg.host_pattern
        if pattern == "always":
            return 1
        if pattern == "random":
            return int(random.random() < 0.5)
        if pattern == "stalls":
            if self.stall_left > 0:
                self.stall_left -= 1
                return 0
            if random.random() < 0.01:
                self.stall_left = random.randint(50, 400)
                return 0
            return int(random.random() < 0.8)
        raise ValueError(pattern)

    def side(self, pkt, index):
        first = index == 0
        last = index == pkt.cells - 1
        nbytes = len(pkt.frame) - CELL_BYTES * index if last else CELL_BYTES
        value = int(first) << F["KP_RS_FIRST"]
        value |= int(last) << F["KP_RS_LAST"]
        value |= nbytes << F["KP_RS_BYTES_LSB"]
        if first:
            value |= pkt.meta << F["KP_RS_META_LSB"]
            value |= pkt.ipv << F["KP_RS_IPV_LSB"]
            value |= pkt.l3off << F["KP_RS_L3OFF_LSB"]
        value |= pkt.enq_depth << F["KP_RS_ENQD_LSB"]
        return value

    @staticmethod
    def occupancy_for(pkt):
        """A whole occupancy that gives the packet's chosen depth, below the floor or above the
        saturation when the depth is at a limit."""
        if pkt.deq_depth == 0:
            return random.randint(0, pkt.cells)
        if pkt.deq_depth == DEPTH_MAX:
            return random.randint(DEPTH_MAX + pkt.cells, CNT_MAX)
        return pkt.deq_depth + pkt.cells

    def release_tag(self, pkt):
        port, prio = divmod(pkt.qid, PRIOS)
        tag = (port << F["KP_RL_PORT_LSB"]) | (prio << F["KP_RL_APRIO_LSB"])
        # the carve flag is drawn at random, and nothing downstream may depend on it
        return tag | (random.getrandbits(1) << F["KP_RL_CARVE"])

    def cell_data(self, pkt, index):
        chunk = pkt.frame[CELL_BYTES * index:CELL_BYTES * (index + 1)]
        chunk = chunk + bytes(random.getrandbits(8) for _ in range(CELL_BYTES - len(chunk)))
        return int.from_bytes(chunk, "little")

    # one cycle
    async def step(self, producer=None):
        d = self.dut
        cfg = self.cfg
        c = self.cycle

        # registered outputs are read just after the edge has settled
        await Timer(1, unit="ps")

        # the link's registered view lags the dequeue it just took by one cycle
        d.lk_q_nonempty.value = self.snapshot
        nonempty = self.snapshot
        if producer is not None:
            producer(self)
        self.snapshot = sum(1 << q for q in range(self.nq) if self.queues[q])

        # the walker takes a new packet only while its own backlog is short
        walker_cells = len(self.walker) + sum(p.cells for _, p in self.done_pipe)
        deq_ready = int(random.random() < cfg.deq_ready_rate and walker_cells < WALKER_CELLS)
        if cfg.ready_gap and self.deq_cycles and self.deq_cycles[-1] == c - 1:
            deq_ready = 0
        d.lk_deq_ready.value = deq_ready

        done = None
        if self.done_pipe and self.done_pipe[0][0] == c:
            _, pkt = self.done_pipe.popleft()
            done = (pkt.qid, len(pkt.frame) - FCS_BYTES)
            for index in range(pkt.cells):
                self.walker.append((pkt, index))
        d.lk_deq_done.value = int(done is not None)
        d.lk_deq_qid.value = done[0] if done else 0
        d.lk_deq_len.value = done[1] if done else 0

        room = int(d.sc_rd_room.value)
        rd_valid = int(bool(self.walker) and room)
        fire = int(self.request is not None and random.random() < cfg.rd_ready_rate)
        rd_ready = int(self.request is None or fire)
        if self.request is not None and not fire:
            self.read_waits += 1
        d.lk_rd_valid.value = rd_valid
        d.lk_rd_side.value = self.side(*self.walker[0]) if rd_valid else random.getrandbits(F["KP_RS_W"])
        d.bf_rd_ready.value = rd_ready
        d.bf_rd_fire.value = fire

        # the count asked for by the last cycle's first cell, every other count at random
        occupancy = random.getrandbits(F["KP_CNT_W"] * self.nq)
        if self.occupancy_due is not None:
            qid, value = self.occupancy_due
            field_mask = ((1 << F["KP_CNT_W"]) - 1) << (F["KP_CNT_W"] * qid)
            occupancy = (occupancy & ~field_mask) | (value << (F["KP_CNT_W"] * qid))
            self.occupancy_due = None
        d.ad_pp_occ_all.value = occupancy

        # a fired read returns its cell in order, a first cell with its packet's enable and depth
        enable = random.getrandbits(self.num_ports)
        if fire:
            pkt, index = self.request
            self.request = None
            d.bf_rd_rl.value = self.release_tag(pkt)
            when = max(c + cfg.buf_latency, self.last_out_cycle + 1)
            if self.inflight:
                when = max(when, self.inflight[-1][0] + 1)
            if random.random() < cfg.buf_jitter and when < c + READ_LATENCY_MAX:
                when += 1
            assert when <= c + READ_LATENCY_MAX, f"cycle {c}: a cell would return {when - c} cycles after its read"
            self.inflight.append((when, pkt, index))
            if index == 0:
                port = pkt.qid // PRIOS
                enable = (enable & ~(1 << port)) | (pkt.telem << port)
                self.occupancy_due = (pkt.qid, self.occupancy_for(pkt))
        else:
            d.bf_rd_rl.value = random.getrandbits(F["KP_RL_W"])
        d.cs_telem_en.value = enable

        if rd_valid and rd_ready:
            self.request = self.walker.popleft()
            self.read_takes += 1

        if self.inflight and self.inflight[0][0] <= c:
            _, pkt, index = self.inflight.popleft()
            d.bf_out_valid.value = 1
            d.bf_out_data.value = self.cell_data(pkt, index)
            d.bf_out_side.value = self.side(pkt, index)
            d.bf_out_ecc_err.value = pkt.ecc[index]
            self.last_out_cycle = c
        else:
            d.bf_out_valid.value = 0

        tready = self.host_ready()
        d.host_tready.value = tready

        await FallingEdge(d.clk)

        # dequeue decision
        deq_valid = int(d.sc_deq_valid.value)
        deq_qid = int(d.sc_deq_qid.value)
        if cfg.check_model:
            want = self.model.step(nonempty, deq_ready, done, cfg.strict_mask, cfg.quanta)
            got = deq_qid if deq_valid else None
            assert got == want, f"cycle {c}: dequeue {got}, model {want}"
        if deq_valid:
            self.check_strict(nonempty, deq_qid)
            pkt = self.queues[deq_qid].popleft()
            self.served.append(pkt)
            self.deq_cycles.append(c)
            if not (cfg.strict_mask >> (deq_qid % PRIOS)) & 1:
                self.drr_bytes[deq_qid % PRIOS] += len(pkt.frame) - FCS_BYTES
            self.expected.append(pkt)
            lo, hi = cfg.done_latency
            when = max(c + random.randint(lo, hi), self.last_done_cycle + 1)
            assert when <= c + hi
            self.last_done_cycle = when
            self.done_pipe.append((when, pkt))

        # host stream
        tvalid = int(d.host_tvalid.value)
        beat = None
        if tvalid:
            beat = (int(d.host_tdata.value), int(d.host_tkeep.value), int(d.host_tlast.value),
                    int(d.host_tuser.value))
        if self.held is not None:
            assert tvalid and beat == self.held, f"cycle {c}: host beat changed under backpressure"
        self.held = beat if (tvalid and not tready) else None
        if tvalid and tready:
            self.accept_beat(*beat)
        if int(d.sc_ev_host_pkt.value):
            self.host_pkts_ev += 1

        await RisingEdge(d.clk)
        self.cycle += 1

    def check_strict(self, nonempty, qid):
        """A strict priority with a committed packet is never passed by a lower one."""
        prio = qid % PRIOS
        mask = self.cfg.strict_mask
        served_strict = (mask >> prio) & 1
        for p in range(PRIOS):
            if not (mask >> p) & 1 or (served_strict and p <= prio):
                continue
            busy = any((nonempty >> (port * PRIOS + p)) & 1 for port in range(self.num_ports))
            assert not busy, f"cycle {self.cycle}: queue {qid} served while strict prio {p} waits"
        self.strict_checks += 1

    def accept_beat(self, data, keep, last, user):
        self.host_beats += 1
        nbytes = bin(keep).count("1")
        assert keep == (1 << nbytes) - 1, f"cycle {self.cycle}: tkeep {keep:#x} not contiguous"
        self.beats.append((data.to_bytes(CELL_BYTES, "little")[:nbytes], nbytes, user))
        if not last:
            assert nbytes == CELL_BYTES, f"cycle {self.cycle}: partial beat without tlast"
            return
        beats = self.beats
        self.beats = []
        assert self.expected, f"cycle {self.cycle}: packet delivered that was never dequeued"
        pkt = self.expected.popleft()
        body = b"".join(b[0] for b in beats)
        want = pkt.expected_bytes()
        assert len(body) == len(want), (
            f"packet {pkt.seq} q{pkt.qid}: {len(body)} bytes, expected {len(want)}")
        assert body == want, f"packet {pkt.seq} q{pkt.qid}: data differs"
        meta_mask = (1 << F["KP_HM_META_W"]) - 1
        ecc = int(any(pkt.ecc))
        first_user = beats[0][2]
        assert first_user & meta_mask == pkt.meta, f"packet {pkt.seq}: metadata differs"
        want_beats, want_last = host_beats(pkt.length, pkt.telem)
        assert (len(beats), beats[-1][1]) == (want_beats, want_last), (
            f"packet {pkt.seq} of {pkt.length} bytes, trailer {pkt.telem}: {len(beats)} beats ending in "
            f"{beats[-1][1]} bytes, expected {want_beats} and {want_last}")
        for i, (_, _, user) in enumerate(beats):
            want_user = (pkt.meta | (pkt.telem << F["KP_HM_TELEM"]) if i == 0 else 0)
            want_user |= ecc << F["KP_HM_ECC"] if i == len(beats) - 1 else 0
            assert user == want_user, f"packet {pkt.seq} beat {i}: tuser {user:#x}, expected {want_user:#x}"
        self.stamped += pkt.telem
        self.delivered.append(pkt)

    async def run(self, cycles, producer=None):
        for _ in range(cycles):
            await self.step(producer)

    async def drain(self, limit=20000):
        """Runs until every dequeued packet is delivered and the unit is idle."""
        for _ in range(limit):
            if (not self.backlog() and not self.expected and not self.done_pipe and not self.walker
                    and self.request is None and not self.inflight and not int(self.dut.sc_busy.value)):
                return
            await self.step()
        raise AssertionError(f"watchdog: not drained after {limit} cycles, "
                             f"{len(self.expected)} packets outstanding, backlog {self.backlog()}, "
                             f"walker {len(self.walker)}, in flight {len(self.inflight)}, "
                             f"done {len(self.done_pipe)}, room {int(self.dut.sc_rd_room.value)}, "
                             f"busy {int(self.dut.sc_busy.value)}")

    def finish(self):
        assert not self.beats, "a partial packet is left on the host stream"
        assert self.host_pkts_ev == len(self.delivered), (
            f"{self.host_pkts_ev} host packet events for {len(self.delivered)} packets")
        order = {}
        for pkt in self.delivered:
            assert order.get(pkt.qid, -1) < pkt.seq, f"queue {pkt.qid} reordered"
            order[pkt.qid] = pkt.seq


def random_meta(qid, mark=0):
    meta = random.getrandbits(F["KP_HM_META_W"])
    meta &= ~(1 << F["KP_HM_MARK"])
    return meta | (mark << F["KP_HM_MARK"])


def random_packet(qid, length):
    frame = bytes(random.getrandbits(8) for _ in range(length))
    return Packet(qid=qid, frame=frame, meta=random_meta(qid))
