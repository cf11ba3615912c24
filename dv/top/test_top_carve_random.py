import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv
from kpenv import packets, regs, watchdog
from kpmac import wire_record
from kpmodel.model import ceil_div, parse_header

SHARED_POOL = 9000
FLOOR = 16
ALPHA = 7
# longer than a run, so that only the first CE arrival of a QP asks for a CNP
CNP_INTERVAL = 4095
# The sources hold while the model has more cells charged than this. With every port's frame in flight on top,
# the shared pool never runs out and the cap is never near, so no pool or cap decision depends on when the host
# read a cell.
CHARGE_LIMIT = 7000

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
PHASES = (("mixed", 40), ("fill", 35), ("quiet", 25))
MIXED_CYCLES = (2000, 9000)
FILL_CYCLES = (2000, 10000)
COMMIT_PERIOD = (1500, 7000)

# the block decides a frame, and rolls a failed one back, within this many cycles of its last beat
DECISION_CYCLES = {1: 64, 4: 1024}
# a rollback reaches the carve by the third cycle after its verdict
ROLLBACK_CYCLES = 3
DRAIN_QUIET = 20000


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
        for port in range(env.num_ports):
            env.driver.set_source(port, self._source(port))
            env.driver.gap[port] = self._gap

    def _gap(self):
        rng = self.rng
        return 0 if rng.random() < 0.95 else rng.randint(1, 200)

    def _source(self, port):
        def source(_port, cycle):
            if not self.on or self.env.model.charged_total > CHARGE_LIMIT:
                return None
            record = self.draw(port)
            record.drawn = cycle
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
        """Tags, DSCP and IP version of a RoCEv2 frame whose received priority is never the parked one."""
        rng = self.rng
        prio = rng.randrange(PARKED)
        trust = self.trust_dscp[port]
        tags = self.tags(least=0 if trust or prio == 0 else 1)
        dscp = 8 * prio + rng.randrange(8) if trust else rng.randrange(64)
        if tags:
            tpid, _, vid = tags[0]
            tags[0] = (tpid, rng.randrange(PARKED) if trust else prio, vid)
        return tags, dscp, rng.choice((4, 6)), 3 if rng.random() < 0.1 else 0

    def roce(self, port, qpn, opcode, length=None, least=0, bad_icrc=False):
        tags, dscp, ipv, ecn = self.shape(port)
        base = max(roce_base(opcode, ipv, len(tags)), 60, least)
        top = self.max_frame[port] - 4
        if length is None:
            length = self.length(base, top)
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


class CarveEnv(PortsEnv):
    """Both builds with the carved packets the block cannot have released, and the failed carved frames whose
    rollback may not have reached the carve yet."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.test = None
        self.failed_carved = []

    def _model_receive(self, record):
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
        self.stop = None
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
        low = 0
        if self.parked:
            low = sum(outcome.charge for outcome in env.expected.get((port, PARKED), ()) if outcome.parked_safe)
        return low, high

    def pending_served(self):
        """Packets expected on scheduling queues that the host is served from."""
        return sum(len(queue) for (port, prio), queue in self.env.expected.items()
                   if not (self.parked and prio == PARKED))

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
            elif env.edge_index() - since > DRAIN_QUIET:
                env.error(f"{self.pending_served()} packets still expected after {DRAIN_QUIET} cycles without a "
                          f"delivery in a drain")
                return

    async def check_counts(self, label):
        """CARVE_USED of every port, SHARED_USED, CHARGED and every counter against the model, with the MAC
        quiet and every packet delivered that the host can be served."""
        env = self.env
        model = env.model
        addrs = [(f"port {port} CARVE_USED", regs.port_reg(port, regs.P_CARVE_USED)) for port in range(self.num_ports)]
        addrs += [("SHARED_USED", regs.SHARED_USED), ("CHARGED", regs.CHARGED)]
        for name, addr in addrs:
            seen = await env.read(addr)
            if seen != model.status_register(addr):
                env.error(f"{label}: {name} {seen}, model {model.status_register(addr)}")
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

    async def phases(self):
        env = self.env
        rng = self.rng
        while env.edge_index() < self.stop:
            phase = rng.choices([name for name, _ in PHASES], [weight for _, weight in PHASES])[0]
            self.phase_counts[phase] += 1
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
        return {
            "packets": self.env.received,
            "carved": self.carved,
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
        self.stop = env.edge_index() + cycles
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
