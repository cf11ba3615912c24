import math
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import WIRE_BYTES, PortsEnv, find_cells, flip
from kpenv import packets, regs, watchdog
from kpmac import wire_record
from kpmodel import telem
from kpmodel.lossless import PFC_WIRE_BYTES, QUANTUM_BITS, delay_bytes, headroom_allowance
from test_top_ecc import victim_payload

SHARED_POOL = 14000
FLOOR = 16
ALPHA = 7
# longer than a run, so that only the first CE arrival of a QP asks for a CNP
CNP_INTERVAL = 4095
# the sources hold while the model has more cells charged than this, far below the cap
CHARGE_LIMIT = 12000

QPNS_PLAIN = (0x000E01, 0x010E02, 0x000E03, 0x020E04)
# received on one priority and scheduled from another
QPNS_OVERRIDE = ((0x000E11, 6), (0x030E12, 1), (0x000E13, 4))
UNKNOWN_QPN = 0x000E7F

KINDS = (
    ("roce", 46), ("roce_override", 12), ("udp", 10), ("raw", 8),
    ("bad_icrc", 4), ("bad_ipcsum", 3), ("bad_length", 3), ("fcs", 3), ("oversize", 2), ("runt", 2),
    ("unknown_qp", 3),
)
NON_IP = ("raw", "oversize", "runt")

# stimulus cycles of each build, cut into phases
CYCLES = {1: 120000, 4: 110000}
PHASES = (("mixed", 35), ("fill", 35), ("quiet", 30))
MIXED_CYCLES = (2000, 9000)
FILL_CYCLES = (2000, 12000)
QUIET_STALL = (100, 1500)
TELEM_PERIOD = (200, 3000)

# The host output is taken as full once complete packets of at least this many cells wait behind a stall. It
# holds 16 cells, and a jumbo packet that the host had begun before the stall can hold up to 145 more.
OUTPUT_FULL_CELLS = telem.HOST_STAGE_CELLS + 160
# the block decides a frame, and rolls a failed one back, within this many cycles of its last beat
DECISION_CYCLES = {1: 64, 4: 1024}
# A packet counts as appended to its queue this long after the decision bound. The specification gives no
# bound for the append, so this margin is the testbench's own.
APPEND_MARGIN = 200
# bounds this far apart count as a wide window in the figures
WIDE_WINDOW = 64
# a drain that delivers nothing for this long has lost a packet
DRAIN_QUIET = 20000

# lossless priorities of each port and the pausing partner
LOSSLESS_COUNTS = (1, 2)
XOFF_CELLS = (60, 400)
PARTNER_RESPONSE = (0, 200)
CABLE_CYCLES = (0, 50)
PAUSE_QUANTA = (300, 0xFFFF)
# the model releases a packet's cells when the host has taken it, later than the block, so it may hold a queue
# in XOFF for longer and charge its frames to headroom
HEADROOM_MARGIN = 400

# ECN thresholds of every queue, so that frames of a queue with an exact depth are marked by the LFSR draw
ECN_MIN = (0, 20)
ECN_MAX = (30, 300)
ECN_SLOPE = (100, 1000)
ECT_SHARE = 0.8

# the reset comes in this part of the stimulus, and the uncorrectable error in a fill phase after it
RESET_WINDOW = (0.2, 0.4)
RESET_TRAFFIC = (500, 3000)
VICTIM_LENGTH = 1400
WORD_BITS = 72
# fill phases added after the stimulus when none after the reset took the error
LATE_FILLS = 3

# storm watchdog time, and frames sent to each queue in drop mode
STORM_US = 2
CYCLES_PER_US = 333
DROP_MODE_FRAMES = 2


def mixed_ready(rng):
    """Host stalls of a mixed phase: runs of random ready with stalls of a few hundred cycles among them."""
    while True:
        busy = rng.choice((0.1, 0.4, 0.7))
        for _ in range(rng.randint(50, 1500)):
            yield rng.random() < busy
        for _ in range(rng.randint(0, 600)):
            yield True


class Sources:
    """Random frames for every port, drawn as the driver asks for them while the phase lets the MAC send."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.on = False
        self.index = 0
        self.psn = 0
        self.kinds = {}
        self.max_frame = [9216] * env.num_ports
        self.trust_dscp = [False] * env.num_ports
        self.names = [kind for kind, _ in KINDS]
        self.weights = [weight for _, weight in KINDS]
        # two priorities of each port take most of the traffic of a phase, the first more than the second, so
        # that their queues run deep
        self.heavy = [[0, 1] for _ in range(env.num_ports)]
        self.heavy_share = 0.6
        # while set, each port sends good RoCEv2 frames on its primer priority only
        self.primer = None
        self.lossless = [set() for _ in range(env.num_ports)]
        self.paused_draws = 0
        # a queue whose depth is exact takes ECT frames, and one of them may take the victim of the ECC error
        self.ect_queue = lambda queue: False
        self.ect = 0
        self.victim_queues = set()
        self.victim = None
        # queues put in drop mode, which take no frame until the model has emptied them
        self.stormed = set()
        # while set, failed RoCEv2 frames keep off the lossless priorities, so that their queues keep exact depths
        # up to XOFF
        self.lossless_clean = False
        self.drop_mode_prios = [[] for _ in range(env.num_ports)]
        self.drop_mode_records = []
        for port in range(env.num_ports):
            env.driver.set_source(port, self._source(port))
            env.driver.gap[port] = self._gap

    def new_phase(self, heavy_share, lossless_share=0.0):
        self.heavy = [self.rng.sample(range(8), 2) for _ in range(self.env.num_ports)]
        for port, heavy in enumerate(self.heavy):
            if self.rng.random() < lossless_share:
                heavy[0] = self.rng.choice(sorted(self.lossless[port]))
                heavy[1] = self.rng.choice([prio for prio in range(8) if prio != heavy[0]])
        self.heavy_share = heavy_share

    def _gap(self):
        rng = self.rng
        return 0 if rng.random() < 0.95 else rng.randint(1, 200)

    def _source(self, port):
        def source(_port, _cycle):
            if self.drop_mode_prios[port]:
                return self.drop_mode_frame(port)
            if not self.on or self.env.model.charged_total > CHARGE_LIMIT:
                return None
            return self.draw(port)
        return source

    # draws
    def length(self, minimum, maximum):
        """Frame length without FCS, weighted toward the ends of a cell, where the trailer changes the beats."""
        rng = self.rng
        pick = rng.random()
        if pick < 0.35:
            top = max((maximum - 60) // telem.CELL_BYTES, 0)
            length = telem.CELL_BYTES * rng.randint(0, top) + rng.choice((60, 61, 62, 63, 64, 65))
        elif pick < 0.45:
            length = minimum
        elif pick < 0.85:
            length = rng.randint(minimum, min(1600, maximum))
        else:
            length = rng.randint(minimum, maximum)
        return min(max(length, minimum), maximum)

    def tags(self, least=0, port=None):
        """VLAN tags; frames other than RoCEv2 keep off the lossless priorities of their port, which only the
        RoCEv2 sources pause."""
        rng = self.rng
        count = rng.choice((0, 0, 1, 1, 2))
        count = max(count, least)
        tpids = (packets.TPID_STAG, packets.TPID_CTAG) if count == 2 else (packets.TPID_CTAG,)
        allowed = [prio for prio in range(8) if port is None or prio not in self.lossless[port]]
        return [(tpids[i], rng.choice(allowed), rng.randint(1, 4000)) for i in range(count)]

    def blocked(self, port, prio):
        queue = 8 * port + prio
        if queue in self.stormed:
            if self.env.model.queues[queue].drop_mode:
                return True
            self.stormed.discard(queue)
        return prio in self.lossless[port] and self.env.paused(port, prio)

    def unblocked(self, port, prio, failing=False):
        clean = failing and self.lossless_clean
        if not self.blocked(port, prio) and not (clean and prio in self.lossless[port]):
            return prio
        self.paused_draws += 1
        return self.rng.choice([other for other in range(8) if not self.blocked(port, other) and
                                not (clean and other in self.lossless[port])])

    def roce(self, port, qpn, ect=False, failing=False, **extra):
        """A RoCEv2 frame whose outer PCP, or DSCP on a port that trusts it, picks its received priority."""
        rng = self.rng
        if self.primer is not None:
            prio = self.primer[port]
        else:
            draw = rng.random()
            prio = self.heavy[port][0 if draw < 0.7 * self.heavy_share else 1] if draw < self.heavy_share else \
                rng.randrange(8)
            prio = self.unblocked(port, prio, failing)
        trust = self.trust_dscp[port]
        tags = self.tags(least=0 if trust or prio == 0 else 1)
        dscp = 8 * prio + rng.randrange(8) if trust else rng.randrange(64)
        if tags:
            tpid, _, vid = tags[0]
            tags[0] = (tpid, prio if not trust else rng.randint(0, 7), vid)
        ipv = rng.choice((4, 6))
        ecn = 3 if rng.random() < 0.1 else 0
        # the mark of an ECT frame is drawn against the queue's depth, which must be exact
        if ect and self.ect_queue(8 * port + prio) and (trust or tags) and rng.random() < ECT_SHARE:
            ecn = rng.choice((1, 2))
            self.ect += 1
        minimum = len(packets.roce(qpn, ipv=ipv, tags=tags))
        length = self.length(max(minimum, 60), self.max_frame[port] - 4)
        self.psn += 1
        return packets.roce_sized(qpn, length, psn=self.psn, ipv=ipv, tags=tags, ecn=ecn, dscp=dscp, **extra)

    def victim_frame(self, port):
        """A RoCEv2 frame with a payload found nowhere else in the buffer, for a queue with an exact depth."""
        queue = self.rng.choice(sorted(queue for queue in self.victim_queues if queue // 8 == port))
        prio = queue % 8
        self.victim_queues = set()
        self.psn += 1
        if self.trust_dscp[port]:
            frame = packets.roce(QPNS_PLAIN[0], psn=self.psn, payload=victim_payload(port, VICTIM_LENGTH),
                                 dscp=8 * prio)
        else:
            frame = packets.roce(QPNS_PLAIN[0], psn=self.psn, payload=victim_payload(port, VICTIM_LENGTH),
                                 tags=((packets.TPID_CTAG, prio, 100 + prio),))
        record = wire_record(packets.with_fcs(frame), port)
        record.kind = "victim"
        self.victim = record
        return record

    def drop_mode_frame(self, port):
        prio = self.drop_mode_prios[port].pop()
        self.psn += 1
        tags = () if self.trust_dscp[port] else ((packets.TPID_CTAG, prio, 200 + prio),)
        frame = packets.roce_sized(QPNS_PLAIN[0], self.rng.randint(60, 1500), psn=self.psn, tags=tags,
                                   dscp=8 * prio)
        record = wire_record(packets.with_fcs(frame), port)
        record.kind = "drop mode"
        self.drop_mode_records.append(record)
        return record

    def draw(self, port):
        rng = self.rng
        if any(queue // 8 == port for queue in self.victim_queues):
            return self.victim_frame(port)
        kind = "roce" if self.primer is not None else rng.choices(self.names, self.weights)[0]
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        self.index += 1
        fcs_error = False
        max_frame = self.max_frame[port]
        if kind == "roce":
            frame = self.roce(port, rng.choice(QPNS_PLAIN), ect=True)
        elif kind == "roce_override":
            frame = self.roce(port, rng.choice(QPNS_OVERRIDE)[0], ect=True)
        elif kind == "unknown_qp":
            frame = self.roce(port, UNKNOWN_QPN, failing=True)
        elif kind == "bad_icrc":
            frame = self.roce(port, rng.choice(QPNS_PLAIN), failing=True, bad_icrc=True)
        elif kind == "fcs":
            frame = self.roce(port, rng.choice(QPNS_PLAIN), failing=True)
            fcs_error = True
        elif kind == "udp":
            tags = self.tags(port=port)
            ipv = rng.choice((4, 6))
            minimum = max(len(packets.udp_ip(ipv=ipv, tags=tags)), 60)
            frame = packets.udp_sized(self.length(minimum, max_frame - 4), ipv=ipv, tags=tags, seed=self.index)
        elif kind == "bad_ipcsum":
            tags = self.tags(port=port)
            minimum = max(len(packets.udp_ip(tags=tags)), 60)
            frame = packets.udp_sized(self.length(minimum, max_frame - 4), tags=tags, seed=self.index)
            frame = packets.corrupt_ipv4_checksum(frame, 14 + 4 * len(tags))
        elif kind == "bad_length":
            tags = self.tags(port=port)
            minimum = max(len(packets.udp_ip(tags=tags)), 60) + 12
            frame = packets.udp_sized(self.length(minimum, max_frame - 4), tags=tags, seed=self.index)
            frame = packets.set_ip_length(frame, 14 + 4 * len(tags), rng.choice((-8, -4, -1, 1, 4)))
        elif kind == "oversize":
            length = rng.randint(max_frame - 3, min(max_frame + 300, 16316))
            frame = packets.raw_l2(length, tags=self.tags(port=port), seed=self.index)
        elif kind == "runt":
            frame = packets.raw_l2(rng.randint(14, 59), seed=self.index)
        else:
            frame = packets.raw_l2(self.length(60, max_frame - 4), tags=self.tags(port=port), seed=self.index)
        record = wire_record(packets.with_fcs(frame), port, fcs_error=fcs_error)
        record.kind = kind
        return record


class TelemEnv(PortsEnv):
    """Both builds with a hook on every frame the model decides and a count of the packets the enable rule
    leaves open."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.received_listeners = []
        self.either = 0
        self.plain = 0
        # a drain with arrivals stopped: the cycle after which a packet's first offer gives an exact dequeue
        # depth, and the accounting queues whose waiting packets were in one scheduling queue
        self.drain_exact_after = None
        self.drain_queues = set()
        self.deq_marks = 0
        self.telem_enq_condition = True
        self.lossless = True
        # pause intervals of the partner of every port and priority, as [start, end) cycles
        self.pauses = [[[] for _ in range(8)] for _ in range(self.num_ports)]
        self.apply_delay = [0] * self.num_ports
        self.pfc_frames_seen = 0
        self.wire_bits = int(WIRE_BYTES[self.num_ports] * 8)
        cocotb.start_soon(self._partner())

    # pausing link partner
    async def _partner(self):
        while True:
            await ClockCycles(self.dut.clk, 16)
            self.take_pfc()

    def take_pfc(self):
        """PFC frames the block sent, counted in the model and applied by each partner after its delay."""
        for port in range(self.num_ports):
            frames, self.port_pfc[port] = self.port_pfc[port], []
            for cycle, pfc in frames:
                self.pfc_frames_seen += 1
                name = "PFC_XOFF_FRAMES" if any(pfc["times"]) else "PFC_XON_FRAMES"
                self.model.port_stats[port][name] += 1
                start = cycle + self.apply_delay[port]
                for prio in range(8):
                    if not pfc["enables"] >> prio & 1:
                        continue
                    intervals = self.pauses[port][prio]
                    if intervals and intervals[-1][1] > start:
                        intervals[-1][1] = start
                    if pfc["times"][prio]:
                        length = math.ceil(pfc["times"][prio] * QUANTUM_BITS / self.wire_bits)
                        intervals.append([start, start + length])

    def paused(self, port, prio):
        self.take_pfc()
        intervals = self.pauses[port][prio]
        while intervals and intervals[0][1] <= self.cycle:
            intervals.pop(0)
        return bool(intervals) and intervals[0][0] <= self.cycle

    def _model_receive(self, record):
        super()._model_receive(record)
        record.outcome.record = record
        for listener in self.received_listeners:
            listener(record)

    def _telem_packet(self, offers, meta, data, expected, *extra):
        after = self.drain_exact_after
        if offers and after is not None and offers[0] > after and (meta.port, meta.aprio) in self.drain_queues:
            expected.exact.add("deq")
            self.deq_marks += 1
        if offers and len(self.model.telem.enable.allowed(meta.port, offers[0])) > 1:
            self.either += 1
        if not meta.telem:
            self.plain += 1
        super()._telem_packet(offers, meta, data, expected, *extra)


class RandomTelem:
    """One seeded run: phases of mixed traffic, host stalls that fill the queues, and quiet drains, with a reset
    in mid-traffic and, in fill phases, an uncorrectable error and the storm watchdog."""

    def __init__(self, dut):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED
        self.rng = random.Random(self.seed)
        self.env = TelemEnv(dut, self.seed)
        env = self.env
        self.num_ports = env.num_ports
        self.sources = Sources(env, random.Random(self.seed + 1))
        self.phase = "quiet"
        self.host_stall = True
        self.phase_counts = {name: 0 for name, _ in PHASES}
        self.telem_writes = 0
        self.stop = None
        self.append_cycles = DECISION_CYCLES[self.num_ports] + APPEND_MARGIN
        # accounting queues whose frames get an exact enqueue depth in the present fill phase
        self.exact_queues = set()
        self.exact_marks = {"enq": 0, "queues left": 0}
        self.sources.ect_queue = lambda queue: queue in self.exact_queues
        self.reset_at = None
        self.resets = 0
        self.writing = False
        self.writes_held = False
        self.ecc_due = False
        self.ecc_injected = 0
        self.victim_outcome = None
        self.storm_due = True
        self.storms = 0
        env.received_listeners.append(self._received)
        env.host.set_pause_generator(self._host_ready(random.Random(self.seed + 2)))

    def _host_ready(self, rng):
        mixed = mixed_ready(rng)
        while True:
            if self.phase == "mixed":
                yield next(mixed)
            else:
                yield self.host_stall

    # exact depths
    def _received(self, record):
        """A frame of a queue that had no cell when the stalled host output filled keeps the enqueue depth exact
        while every frame of the queue is a forwarded IP frame charged the cells it is stored in."""
        outcome = record.outcome
        if not self.exact_queues or outcome.meta is None or not outcome.admitted:
            return
        meta = outcome.meta
        queue = 8 * meta.port + meta.aprio
        if queue not in self.exact_queues:
            return
        if outcome.forwarded and record.kind not in NON_IP and meta.cells == outcome.cells_used:
            outcome.exact.add("enq")
            self.exact_marks["enq"] += 1
        else:
            self.exact_queues.discard(queue)
            self.exact_marks["queues left"] += 1

    def empty_queues(self):
        """Accounting queues with no cell in the model and no failed frame whose charge may still be held."""
        env = self.env
        depths = env.model.telem.depths
        now = env.edge_index()
        empty = set()
        for queue, counts in enumerate(env.model.queues):
            if counts.occupancy:
                continue
            held = [frame for frame in depths.queues.get(queue, ()) if not frame.forwarded and
                    frame.rollback.latest > now]
            if not held:
                empty.add(queue)
        return empty

    def output_full(self):
        """Complete packets behind the stalled host output hold enough cells to fill it."""
        env = self.env
        now = env.edge_index()
        waiting = 0
        for queue in env.expected.values():
            for outcome in queue:
                record = outcome.record
                if record.end_cycle is not None and record.end_cycle + self.append_cycles <= now:
                    waiting += outcome.cells_used
        return waiting >= OUTPUT_FULL_CELLS

    # phases
    async def configure(self, reset=True):
        """Registers drawn afresh, after a reset of its own or one that came in mid-traffic."""
        env = self.env
        rng = self.rng
        sources = self.sources
        strict = rng.choice((0, 0x80, 0xC0, rng.randint(0, 255)))
        if reset:
            await env.reset()
        await env.wait_init()
        await env.write(regs.SHARED_POOL, SHARED_POOL)
        await env.write(regs.CNP_INTERVAL, CNP_INTERVAL)
        await env.write(regs.STRICT_MASK, strict)
        for prio in range(8):
            await env.write(regs.DRR_QUANTUM + 4 * prio, rng.choice((256, 1024, 2048, 9216)))

        default_prio = []
        xoff = []
        for port in range(self.num_ports):
            sources.trust_dscp[port] = rng.random() < 0.4
            sources.max_frame[port] = rng.choice((1522, 2048, 4096, 9216, 9216))
            default_prio.append(rng.randrange(8))
            choices = [prio for prio in range(1, 8) if prio != default_prio[-1]]
            sources.lossless[port] = set(rng.sample(choices, rng.choice(LOSSLESS_COUNTS)))
            lossless = sum(1 << prio for prio in sources.lossless[port])
            cfg = int(sources.trust_dscp[port]) | (default_prio[-1] << 1) | (lossless << 8)

            # headroom by the sizing rule for the partner's delay
            response = rng.randint(*PARTNER_RESPONSE)
            cable = rng.randint(*CABLE_CYCLES)
            env.apply_delay[port] = math.ceil(PFC_WIRE_BYTES / WIRE_BYTES[self.num_ports]) + 2 * cable + response
            delay = delay_bytes(response, cable, WIRE_BYTES[self.num_ports])
            headroom = len(sources.lossless[port]) * headroom_allowance(sources.max_frame[port], delay)
            quanta = rng.choice((PAUSE_QUANTA[1], rng.randint(*PAUSE_QUANTA)))
            pause_cycles = quanta * QUANTUM_BITS // env.wire_bits
            port_regs = {regs.P_CFG: cfg, regs.P_MAX_FRAME: sources.max_frame[port],
                         regs.P_HEADROOM: headroom + HEADROOM_MARGIN, regs.P_PAUSE_QUANTA: quanta,
                         regs.P_REFRESH: min(pause_cycles // 2, 50000)}
            for offset, value in port_regs.items():
                await env.write(regs.port_reg(port, offset), value)

            for prio in range(8):
                queue_regs = {regs.Q_ALPHA: ALPHA, regs.Q_FLOOR: FLOOR}
                low = rng.randint(*ECN_MIN)
                queue_regs.update({regs.Q_ECN_MIN: low, regs.Q_ECN_MAX: low + rng.randint(*ECN_MAX),
                                   regs.Q_ECN_SLOPE: rng.randint(*ECN_SLOPE)})
                if prio in sources.lossless[port]:
                    threshold = rng.randint(*XOFF_CELLS)
                    xoff.append((port, prio, threshold))
                    queue_regs.update({regs.Q_XOFF: threshold, regs.Q_XON: rng.randint(0, threshold // 2)})
                for offset, value in queue_regs.items():
                    await env.write(regs.queue_reg(port, prio, offset), value)
        await env.write(regs.COMMIT, 1)

        for port in range(self.num_ports):
            await env.telem_enable(port, 1)
        for qpn in QPNS_PLAIN:
            await env.qp_install(qpn)
        for qpn, prio in QPNS_OVERRIDE:
            await env.qp_install(qpn, ovr_en=True, ovr_prio=prio)
        await env.enable_ports((1 << self.num_ports) - 1)
        env.log.info("STRICT_MASK 0x%02x; by port TRUST_DSCP %s, DEFAULT_PRIO %s, MAX_FRAME %s, lossless %s; "
                     "XOFF by queue %s", strict, sources.trust_dscp, default_prio, sources.max_frame,
                     [sorted(prios) for prios in sources.lossless], xoff)

    async def reset_in_traffic(self):
        """Traffic with the host reading, then a reset with frames and packets in flight."""
        env = self.env
        self.phase = "mixed"
        self.sources.on = True
        await ClockCycles(self.dut.clk, self.rng.randint(*RESET_TRAFFIC))
        self.writes_held = True
        while self.writing:
            await RisingEdge(self.dut.clk)
        env.log.info("reset at cycle %d with %d packets buffered", env.edge_index(), env.pending())
        env.take_pfc()
        self.sources.on = False
        self.exact_queues = set()
        await env.reset()
        env.port_pfc = [[] for _ in range(self.num_ports)]
        await self.configure(reset=False)
        self.writes_held = False
        self.resets += 1
        self.ecc_due = True

    def victim_pending(self):
        """Whether a victim is chosen, waits for its error or is still on its way to the host."""
        sources = self.sources
        if sources.victim_queues or sources.victim is not None:
            return True
        outcome = self.victim_outcome
        return outcome is not None and any(queued is outcome for queue in self.env.expected.values()
                                           for queued in queue)

    def inject_error(self):
        """A double-bit error in a stored cell of the victim, which the host output has not read."""
        env = self.env
        record = self.sources.victim
        self.sources.victim = None
        outcome = getattr(record, "outcome", None)
        if outcome is None or not outcome.forwarded:
            return
        data = outcome.data
        cells = [data[64 * index:64 * index + 64] for index in range(2, len(data) // 64)]
        found = find_cells(self.dut, cells)
        if len(found) != len(cells):
            env.error(f"{len(found)} of {len(cells)} victim cells found in the data banks")
            return
        pick = self.rng.choice(sorted(found))
        bank, row = found[pick]
        word = self.rng.randrange(8)
        bits = self.rng.sample(range(64), 2)
        flip(self.dut.u_buf.g_bank[bank].u_ram.mem[row], [WORD_BITS * word + bit for bit in bits])
        cell = pick + 2
        env.loose[id(outcome)] = (64 * cell + 8 * word, 64 * cell + 8 * word + 8)
        outcome.meta.ecc = True
        self.victim_outcome = outcome
        env.model.global_stats["ECC_UNCORRECTABLE"] += 1
        env.model.int_status |= 1 << regs.INT_ECC_UNCORRECTABLE
        self.ecc_due = False
        self.ecc_injected += 1
        env.log.info("uncorrectable error in cell %d of the victim on port %d, bank %d row %d", cell,
                     outcome.meta.port, bank, row)

    async def wait_quiet_mac(self):
        self.sources.on = False
        while self.env.driver.busy():
            await RisingEdge(self.dut.clk)

    async def fill(self, cycles):
        """Host stalled while frames arrive; once the output is full, the queues still empty get exact enqueue
        depths until a frame breaks the rule."""
        env = self.env
        rng = self.rng
        clk = self.dut.clk
        self.host_stall = True
        start = env.edge_index()
        self.sources.primer = [rng.choice([prio for prio in range(8) if prio not in heavy and prio not in lossless])
                               for heavy, lossless in zip(self.sources.heavy, self.sources.lossless)]
        self.sources.on = True
        while not self.output_full() and env.edge_index() - start < cycles:
            await ClockCycles(clk, 16)
        self.sources.primer = None
        if self.output_full():
            self.exact_queues = self.empty_queues()
            self.sources.lossless_clean = True
            if self.ecc_due:
                # the victim's port keeps TELEM.EN set until the victim is delivered, so that it is stamped
                self.sources.victim_queues = {queue for queue in self.exact_queues
                                              if queue % 8 not in self.sources.lossless[queue // 8]
                                              and env.model.telem_enabled(queue // 8)}
        await ClockCycles(clk, max(cycles - (env.edge_index() - start), 0))

        # every frame is decided before the host reads again
        await self.wait_quiet_mac()
        await ClockCycles(clk, self.append_cycles)
        exact, self.exact_queues = self.exact_queues, set()
        self.sources.lossless_clean = False
        self.sources.victim_queues = set()
        if self.sources.victim is not None:
            self.inject_error()

        # The block's XOFF set is known only when every queue the model holds in XOFF had an exact depth,
        # because the block's occupancy of any other queue is at most the model's.
        xoff = {queue for queue, counts in enumerate(env.model.queues) if counts.xoff}
        if self.storm_due and xoff and xoff <= exact:
            await self.storm(xoff)

    async def storm(self, queues):
        """The storm watchdog put on with the host stalled, so that the queues in XOFF enter drop mode, and a few
        frames of each dropped."""
        env = self.env
        clk = self.dut.clk
        counter = regs.global_stat("STORM")
        before = await env.read64(counter)
        await env.write(regs.WATCHDOG_TIME, STORM_US)
        for _ in range(4 * STORM_US):
            await ClockCycles(clk, CYCLES_PER_US)
            if await env.read64(counter) - before >= len(queues):
                break
        await env.write(regs.WATCHDOG_TIME, 0)
        storms = await env.read64(counter) - before
        env.log.info("storm watchdog: %d of the queues %s in XOFF put in drop mode", storms, sorted(queues))
        if storms != len(queues):
            env.error(f"STORM counts {storms} with {len(queues)} queues in XOFF for {4 * STORM_US} us")
        for queue in sorted(queues):
            env.model.storm(queue // 8, queue % 8)
            self.sources.stormed.add(queue)
            self.sources.drop_mode_prios[queue // 8] += [queue % 8] * DROP_MODE_FRAMES
        self.storm_due = False
        self.storms += storms

        sent = len(self.sources.drop_mode_records)
        while any(self.sources.drop_mode_prios) or env.driver.busy():
            await RisingEdge(clk)
        await ClockCycles(clk, self.append_cycles)
        for record in self.sources.drop_mode_records[sent:]:
            reason = record.outcome.reason if record.outcome is not None else None
            if reason != "DROPMODE":
                env.error(f"a frame of port {record.port} sent in drop mode has the model's outcome {reason}")

    async def quiet(self):
        """The MAC stops with the host stalled, then the host drains the buffer. Once the last frame is decided
        and 24 more host beats are taken, every packet whose accounting queue waited in one scheduling queue
        has an exact dequeue depth."""
        env = self.env
        clk = self.dut.clk
        self.host_stall = True
        await self.wait_quiet_mac()
        last = max((record.end_cycle for port in env.driver.ports for record in port.sent[-1:]
                    if record.end_cycle is not None), default=env.edge_index())
        settled = last + DECISION_CYCLES[self.num_ports] + 1
        scheduled = {}
        for queue in env.expected.values():
            for outcome in queue:
                key = (outcome.meta.port, outcome.meta.aprio)
                scheduled.setdefault(key, set()).add(outcome.meta.qprio)
        env.drain_queues = {key for key, prios in scheduled.items() if len(prios) == 1}
        await ClockCycles(clk, max(settled - env.edge_index(), 0) + self.rng.randint(*QUIET_STALL))
        self.host_stall = False
        env.drain_exact_after = await self.host_beat_from(settled, telem.ENABLE_SETTLE_BEATS)
        await self.drain_host()
        env.drain_exact_after = None
        env.drain_queues = set()

    async def host_beat_from(self, start, count):
        """Cycle in which the host takes its count-th beat from cycle start on, or None when the buffer empties
        first."""
        env = self.env
        dut = self.dut
        taken = 0
        idle = 0
        while env.pending() and idle < DRAIN_QUIET:
            await RisingEdge(dut.clk)
            idle += 1
            if env.edge_index() >= start and int(dut.host_tvalid.value) and int(dut.host_tready.value):
                idle = 0
                taken += 1
                if taken == count:
                    return env.edge_index()
        return None

    async def drain_host(self):
        env = self.env
        seen = env.received
        since = env.edge_index()
        while env.pending():
            await ClockCycles(self.dut.clk, 16)
            if env.received != seen:
                seen = env.received
                since = env.edge_index()
            elif env.edge_index() - since > DRAIN_QUIET:
                env.error(f"{env.pending()} packets still expected after {DRAIN_QUIET} cycles without a delivery "
                          f"in a drain")
                return

    async def phases(self):
        env = self.env
        rng = self.rng
        late_fills = 0
        while env.edge_index() < self.stop or (self.ecc_due and late_fills < LATE_FILLS):
            if not self.resets and env.edge_index() >= self.reset_at:
                await self.reset_in_traffic()
                continue
            phase = rng.choices([name for name, _ in PHASES], [weight for _, weight in PHASES])[0]
            if env.edge_index() >= self.stop:
                phase = "fill"
                late_fills += 1
            self.phase_counts[phase] += 1
            self.sources.new_phase(0.85 if phase == "fill" else 0.6, 0.5 if phase == "fill" else 0.0)
            if phase == "quiet":
                self.phase = "quiet"
                await self.quiet()
            elif phase == "fill":
                self.phase = "fill"
                await self.fill(rng.randint(*FILL_CYCLES))
            else:
                self.phase = "mixed"
                self.sources.on = True
                await ClockCycles(self.dut.clk, rng.randint(*MIXED_CYCLES))
        self.phase = "quiet"
        await self.quiet()

    async def write_enables(self):
        env = self.env
        rng = self.rng
        while env.edge_index() < self.stop:
            await ClockCycles(self.dut.clk, rng.randint(*TELEM_PERIOD))
            if self.writes_held or self.victim_pending():
                continue
            self.writing = True
            await env.telem_enable(rng.randrange(self.num_ports), 1 if rng.random() < 0.75 else 0)
            self.writing = False
            self.telem_writes += 1

    # figures
    def stimulus_figures(self):
        env = self.env
        stamps = env.stamps
        bounded = [stamp for stamp in stamps if stamp.bounds is not None]
        lengths = [stamp.meta.length for stamp in stamps]
        return {
            "packets": env.received,
            "stamped": len(stamps),
            "plain": env.plain,
            "either by the enable rule": env.either,
            "TELEM writes": self.telem_writes,
            "trailer over two beats": sum(1 for length in lengths if length % 64 in (61, 62, 63)),
            "extra beat": sum(1 for length in lengths if length % 64 in (61, 62, 63, 0)),
            "one beat of 64 bytes": sum(1 for length in lengths if length == 60),
            "non-IP stamped": sum(1 for stamp in stamps if stamp.outcome.record.kind in NON_IP),
            "override stamped": sum(1 for stamp in stamps if stamp.meta.qprio != stamp.meta.aprio),
            "wide ENQ windows": sum(1 for stamp in bounded if stamp.bounds.enq.high - stamp.bounds.enq.low >=
                                    WIDE_WINDOW),
            "wide DEQ windows": sum(1 for stamp in bounded if stamp.bounds.deq.high - stamp.bounds.deq.low >=
                                    WIDE_WINDOW),
            "ENQ windows of one value": sum(1 for stamp in bounded if stamp.bounds.enq.exact()),
            "DEQ windows of one value": sum(1 for stamp in bounded if stamp.bounds.deq.exact()),
            "ENQ exact": sum(1 for stamp in stamps if stamp.enq_exact is not None),
            "ENQ exact above 0": sum(1 for stamp in stamps if stamp.enq_exact),
            "ENQ exact by the release points": sum(1 for stamp in stamps if stamp.enq_condition is not None),
            "ENQ exact by the release points above 0": sum(1 for stamp in stamps if stamp.enq_condition),
            "DEQ exact": sum(1 for stamp in stamps if stamp.deq_exact is not None),
            "largest ENQ_DEPTH": max((stamp.enq for stamp in stamps), default=0),
            "largest DEQ_DEPTH": max((stamp.deq for stamp in stamps), default=0),
            "DEQ exact above 0": sum(1 for stamp in stamps if stamp.deq_exact),
            "exact marks": dict(self.exact_marks, deq=env.deq_marks),
            "ECT frames": self.sources.ect,
            "marked by the block": sum(1 for stamp in stamps if stamp.meta.mark),
            "uncorrectable errors": self.ecc_injected,
            "stamped with bit 95": sum(1 for stamp in stamps if stamp.meta.ecc),
            "resets": self.resets,
            "storms": self.storms,
            "frames dropped in drop mode": sum(1 for record in self.sources.drop_mode_records
                                               if record.outcome is not None and
                                               record.outcome.reason == "DROPMODE"),
            "PFC frames": env.pfc_frames_seen,
            "draws moved to another priority": self.sources.paused_draws,
            "phases": self.phase_counts,
            "frames by kind": dict(sorted(self.sources.kinds.items())),
        }

    async def run(self):
        env = self.env
        cycles = CYCLES[self.num_ports]
        env.log.info("seed %d (COCOTB_RANDOM_SEED %s), %d cycles of stimulus on %d ports", self.seed,
                     os.environ.get("COCOTB_RANDOM_SEED", "unset"), cycles, self.num_ports)
        await self.configure()
        self.stop = env.edge_index() + cycles
        self.reset_at = env.edge_index() + int(cycles * self.rng.uniform(*RESET_WINDOW))
        writes = cocotb.start_soon(self.write_enables())
        await self.phases()
        await writes

        # the partner keeps to its pauses and the headroom follows the sizing rule, so no lossless frame is lost
        status = await env.read(regs.INT_STATUS)
        if status >> regs.INT_LOSSLESS_DROP & 1 or env.model.int_status >> regs.INT_LOSSLESS_DROP & 1:
            env.error(f"lossless drop cause set: INT_STATUS 0x{status:02x}, model 0x{env.model.int_status:02x}")
        try:
            await env.finish_ports(qpns=QPNS_PLAIN + tuple(qpn for qpn, _ in QPNS_OVERRIDE), expect_pfc=True)
        finally:
            figures = self.stimulus_figures()
            env.log.info("stimulus: %s", figures)
        for name in ("stamped", "plain", "either by the enable rule", "ENQ exact above 0", "DEQ exact above 0",
                     "ENQ exact by the release points above 0", "marked by the block", "stamped with bit 95",
                     "resets", "storms", "PFC frames"):
            if not figures[name]:
                env.error(f"'{name}' is 0 in this run")
        env.check()


@cocotb.test()
async def telem_random(dut):
    """Random frames of every kind on every port, lossless priorities paused by the partner, ECN marks, host
    stalls, TELEM writes, a reset, an uncorrectable error and a storm, every trailer checked."""
    test = RandomTelem(dut)
    await watchdog(test.run(), CYCLES[test.num_ports] + 200000)
