import random
from fractions import Fraction
from functools import lru_cache
from itertools import compress

from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import CLK_NS, HOST_BYTES, DrivenEnv, Meta, packets, regs, watchdog
from kpmac import WIRE_OVERHEAD, wire_record
from kprx import PfcRx, control_frame, mac_string, pause_frame, pfc_frame

# bytes on the wire in one 3 ns cycle
WIRE_100G = Fraction(75, 2)
WIRE_25G = Fraction(75, 8)

QPNS = (0x000C01, 0x010C02, 0x000C03, 0x020C04)

# per-port counters of frames that never reach the host
PORT_DROPS = ("DROP_RUNT", "DROP_FCS", "DROP_OVERSIZE", "DISCARD_SYNC", "DROP_IPCSUM", "DROP_ICRC", "DROP_LENGTH",
              "DROP_UNKNOWN_QP", "DROP_OVERFLOW", "DROP_OVERRUN")

# every residue modulo 64 over the whole range, then the edges
SWEEP_LENGTHS = list(range(64, 9217, 65)) + [64, 65, 127, 128, 129, 9215, 9216]
RUN_LENGTHS = (64, 65, 127, 128, 129)

# Minimum frames open and close every plan. The host bus is faster than the wire, so by the last of them the
# host has caught up with any longer frame ahead, and the first and last packets leave with the same latency.
GUARD_FRAMES = 128

KINDS = (
    ("roce", 4, 0), ("roce", 4, 1), ("roce", 4, 2),
    ("roce", 6, 0), ("roce", 6, 1), ("roce", 6, 2),
    ("udp", 0, 0), ("raw", 0, 0),
)

# RC RDMA READ response First, Middle, Last and Only, which a port with CARVE set carves
READ_OPCODES = (0x0D, 0x0E, 0x0F, 0x10)
CARVE_KINDS = KINDS + (("read", 4, 0), ("read", 6, 1), ("read", 4, 2), ("read", 6, 0))

CTAG = packets.TPID_CTAG
STAG = packets.TPID_STAG
UDP_SHAPES = ((4, 0), (6, 0), (4, 1), (6, 1), (4, 2), (6, 2))


def tag_list(count, rng):
    tpids = (STAG, CTAG) if count == 2 else (CTAG,)
    return tuple((tpids[i], rng.randint(0, 7), 100 + i) for i in range(count))


@lru_cache(maxsize=None)
def kind_minimum(kind):
    """Shortest wire length of a kind, FCS included."""
    name, ipv, ntags = kind
    if name in ("roce", "read"):
        tags = [(CTAG, 0, 1)] * ntags
        return max(len(packets.roce(QPNS[0], ipv=ipv, tags=tags)) + 4, 64)
    if name == "udp":
        return min(udp_minimum(shape) for shape in UDP_SHAPES)
    return 64


@lru_cache(maxsize=None)
def udp_minimum(shape):
    ipv, ntags = shape
    return max(len(packets.udp_ip(ipv=ipv, tags=[(CTAG, 0, 1)] * ntags)) + 4, 64)


def udp_shape(index, wire_len):
    # other UDP rotates over both IP versions and zero to two tags, as far as the length allows
    fitting = [shape for shape in UDP_SHAPES if udp_minimum(shape) <= wire_len] or [UDP_SHAPES[0]]
    return fitting[index % len(fitting)]


@lru_cache(maxsize=4096)
def roce_template(qpn, length, ipv, tags):
    return packets.roce_sized(qpn, length, ipv=ipv, tags=tags)


@lru_cache(maxsize=4096)
def read_template(qpn, length, ipv, tags, opcode):
    base = len(packets.roce(qpn, opcode=opcode, ipv=ipv, tags=tags))
    payload = bytes(i & 0xFF for i in range(max(length - base, 0)))
    return packets.roce(qpn, opcode=opcode, payload=payload, ipv=ipv, tags=tags, pad_to=length)


def build_frame(kind, wire_len, index, rng):
    """Frame of one kind with its FCS, wire_len long or the kind's minimum; index makes it unique."""
    name, ipv, ntags = kind
    length = max(wire_len, kind_minimum(kind)) - 4
    stamp = index.to_bytes(4, "big")
    if name == "roce":
        qpn = QPNS[index % len(QPNS)]
        tags = tag_list(ntags, rng)
        frame = packets.with_psn(roce_template(qpn, length, ipv, tags), 14 + 4 * ntags, index)
    elif name == "read":
        qpn = QPNS[index % len(QPNS)]
        tags = tag_list(ntags, rng)
        opcode = READ_OPCODES[index % len(READ_OPCODES)]
        frame = packets.with_psn(read_template(qpn, length, ipv, tags, opcode), 14 + 4 * ntags, index)
    elif name == "udp":
        ipv, ntags = udp_shape(index, length + 4)
        tags = tag_list(ntags, rng)
        room = length - len(packets.udp_ip(ipv=ipv, tags=tags))
        payload = (stamp + bytes((index + 3 * i) & 0xFF for i in range(max(room - 4, 0))))[:max(room, 0)]
        frame = packets.udp_ip(payload, ipv=ipv, tags=tags, pad_to=length)
    else:
        tags = tag_list(index % 3, rng)
        frame = packets.raw_l2(length, tags=tags, seed=index)
        body = 14 + 4 * len(tags)
        frame = frame[:body] + stamp + frame[body + 4:]
    if len(frame) != length:
        raise ValueError(f"{name} frame of {len(frame)} bytes, wanted {length}")
    return packets.with_fcs(frame)


def sweep_plan(num_ports, seed, per_length=4, kinds=KINDS):
    """Per port, the sweep pairs of length and kind, shuffled, between the guards.

    Each length is sent per_length times. The kinds rotate so that every kind meets every residue modulo 64.
    """
    rng = random.Random(seed)
    plans = [[] for _ in range(num_ports)]
    for position, length in enumerate(SWEEP_LENGTHS):
        for copy in range(per_length):
            kind = kinds[(position + position // 64 + 2 * copy) % len(kinds)]
            plans[copy % num_ports].append((length, kind))
    for plan in plans:
        rng.shuffle(plan)
    return [guarded(plan) for plan in plans]


def guarded(plan):
    guard = [(64, KINDS[0])] * GUARD_FRAMES
    return guard + plan + guard


def run_plan(num_ports, lengths, frames_per_port):
    """Sustained runs of one length each, cycling over the kinds that fit in it, between the same guards."""
    plans = [[] for _ in range(num_ports)]
    for length in lengths:
        fitting = [kind for kind in KINDS if kind_minimum(kind) <= length]
        for port in range(num_ports):
            for count in range(frames_per_port):
                plans[port].append((length, fitting[(count + port) % len(fitting)]))
    return [guarded(plan) for plan in plans]


class PortFeed:
    """Frame source of one port for the driver."""

    def __init__(self):
        self.records = []
        self.position = 0

    def pending(self):
        return self.position < len(self.records)

    def __call__(self, port, cycle):
        if self.position >= len(self.records):
            return None
        record = self.records[self.position]
        self.position += 1
        return record


class RateEnv(DrivenEnv):
    """Paced MAC on every port, a host that never stalls and a scoreboard that tells drops apart.

    A packet the model forwards but the block never delivers is recorded as lost, and its admission is
    taken back in the model so that the rest of the run is still predicted.
    """

    def __init__(self, dut, seed, num_ports, mac_w, wire_bytes_per_cycle):
        super().__init__(dut, seed, num_ports, mac_w, wire_bytes_per_cycle)
        self.feeds = [PortFeed() for _ in range(num_ports)]
        for port in range(num_ports):
            self.driver.set_source(port, self.feeds[port])
        self.credit_gap = 0
        self.lost = []
        self.max_backlog = 0
        self.delivered_by_port = [0] * num_ports
        self.frame_bytes = 0
        self.beats = 0
        self.plain_beats = 0
        self.peak_carve = [0] * num_ports

    # scoreboard
    def _host_packet(self, frame):
        lanes = len(frame.tdata)
        data = bytes(compress(frame.tdata, frame.tkeep))
        first = frame.tuser[0]
        last = frame.tuser[lanes - HOST_BYTES]
        meta = Meta.unpack(first, last)
        self.frame_bytes += meta.length + 4
        self.beats += lanes // HOST_BYTES
        self.plain_beats += -(-meta.length // HOST_BYTES)
        body = data[:meta.length] if meta.telem else data
        queue = self.expected.get((meta.port, meta.qprio))
        if queue:
            match = next((position for position, outcome in enumerate(queue)
                          if outcome.data == body and outcome.meta == meta), None)
            for _ in range(match or 0):
                self._lose(queue.popleft())
            self.delivered_by_port[meta.port] += 1
        super()._host_packet(frame)

    def _lose(self, outcome):
        self.lost.append(outcome)
        self.model.undo_admission(outcome)
        self.model.telem.depths.withdrawn(outcome)

    def _model_receive(self, record):
        super()._model_receive(record)
        self.peak_carve[record.port] = max(self.peak_carve[record.port], self.model.carve_port_used[record.port])
        backlog = self.pending()
        if backlog > self.max_backlog:
            self.max_backlog = backlog

    # traffic
    def load(self, plans, seed):
        rng = random.Random(seed)
        index = 0
        for port, plan in enumerate(plans):
            for length, kind in plan:
                self.feeds[port].records.append(wire_record(build_frame(kind, length, index, rng), port))
                index += 1

    def load_wire(self, port, wires):
        for wire in wires:
            self.feeds[port].records.append(wire_record(wire, port))

    def offered(self):
        return [record for feed in self.feeds for record in feed.records]

    async def bring_up_rate(self, shared_pool=14000, floor=32, alpha=3, telem=False, carve=0):
        await self.reset()
        await self.wait_init()
        await self.write(regs.SHARED_POOL, shared_pool)
        for port in range(self.num_ports):
            for prio in range(8):
                await self.write(regs.queue_reg(port, prio, regs.Q_ALPHA), alpha)
                await self.write(regs.queue_reg(port, prio, regs.Q_FLOOR), floor)
            if carve:
                await self.write(regs.port_reg(port, regs.P_CARVE), carve)
        await self.write(regs.COMMIT, 1)
        for qpn in QPNS:
            await self.qp_install(qpn)
        if telem:
            for port in range(self.num_ports):
                await self.telem_enable(port, 1)
        await self.enable_ports((1 << self.num_ports) - 1)

    async def settle(self, quiet_cycles=4000):
        """Waits for the MAC side to finish and the host to fall quiet, then counts what never arrived."""
        while self.driver.busy() or any(feed.pending() for feed in self.feeds):
            await ClockCycles(self.dut.clk, 16)
        last_seen = self.received
        quiet_since = self.cycle
        while self.pending():
            await ClockCycles(self.dut.clk, 64)
            if self.received != last_seen:
                last_seen = self.received
                quiet_since = self.cycle
            elif self.cycle - quiet_since > quiet_cycles:
                break
        for queue in self.expected.values():
            while queue:
                self._lose(queue.popleft())
        while self.credit_queue or not self.host.idle():
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, 200)

    # figures
    def rates(self):
        """Offered and delivered rates in Gb/s of frame bytes with FCS, and the windows they were taken over.

        The offered rate is taken over the wire time of the frames, preambles and gaps included, and the
        delivered rate from the first to the last host beat.
        """
        records = [record for record in self.offered() if record.start_cycle is not None]
        first = min(record.start_cycle for record in records)
        last = max(record.end_cycle for record in records)
        offered_bytes = sum(len(record.wire) for record in records)
        wire_bytes = sum(len(record.wire) + WIRE_OVERHEAD for record in records)
        mac_cycles = last - first + 1
        wire_cycles = mac_cycles
        if self.driver.wire_rate is not None:
            start = min(start for start in self.driver.wire_start if start is not None)
            wire_cycles = float(max(free for free in self.driver.wire_free if free is not None) - start)
        host_cycles = (self.last_host_cycle or 0) - (self.first_host_cycle or 0) + 1
        # frame bytes with FCS, whether the FCS bytes were left out or carried a trailer
        delivered_bytes = self.frame_bytes
        return {
            "frames": len(records),
            "delivered": self.received,
            "lost": len(self.lost),
            "mac_cycles": mac_cycles,
            "wire_cycles": wire_cycles,
            "host_cycles": host_cycles,
            "wire_gbps": wire_bytes * 8 / (wire_cycles * CLK_NS),
            "offered_gbps": offered_bytes * 8 / (wire_cycles * CLK_NS),
            "delivered_gbps": delivered_bytes * 8 / (host_cycles * CLK_NS),
            "max_backlog": self.max_backlog,
            "host_beats": self.beats,
            "plain_beats": self.plain_beats,
            "stamped": len(self.stamps),
        }

    def lost_summary(self):
        """Lost packets by port, RoCEv2 or not, and wire length band."""
        bands = {}
        for outcome in self.lost:
            meta = outcome.meta
            wire = meta.length + 4
            band = "64-129" if wire < 130 else "130-1518" if wire <= 1518 else "1519-9216"
            key = f"port{meta.port} {'roce' if meta.roce else 'other'} {band}"
            bands[key] = bands.get(key, 0) + 1
        return dict(sorted(bands.items()))

    async def read_drops(self):
        """Drop counters of the block that a lost packet can land in."""
        drops = {"DROP_OVERRUN": await self.read64(regs.global_stat("DROP_OVERRUN")),
                 "DROP_NO_FREE_CELL": await self.read64(regs.global_stat("DROP_NO_FREE_CELL"))}
        for reason in regs.DROP_REASONS:
            total = 0
            for qid in range(8 * self.num_ports):
                total += await self.read64(regs.drop_stat(qid, reason))
            drops[reason] = total
        admitted = 0
        for port in range(self.num_ports):
            admitted += await self.read64(regs.port_stat(port, "ADMIT"))
        drops["ADMIT"] = admitted
        return drops

    def model_drops(self):
        drops = {"DROP_OVERRUN": self.model.global_stats["DROP_OVERRUN"],
                 "DROP_NO_FREE_CELL": self.model.global_stats["DROP_NO_FREE_CELL"]}
        for reason in regs.DROP_REASONS:
            drops[reason] = sum(stats[reason] for stats in self.model.drop_stats)
        drops["ADMIT"] = sum(stats["ADMIT"] for stats in self.model.port_stats)
        return drops

    async def finish_rate(self, strict, lossless_ports=()):
        """Strict: zero drops and every counter as the model has it. Otherwise every drop counted."""
        await self.settle()
        figures = self.rates()
        seen = await self.read_drops()
        model = self.model_drops()
        figures["counters"] = seen
        figures["lost_by"] = self.lost_summary()
        unmodelled = ("ADMIT", "DROP_OVERRUN", "DROP_NO_FREE_CELL", "DROP_OVERFLOW") + regs.DROP_REASONS
        if strict:
            if self.lost:
                self.error(f"{len(self.lost)} packets lost, block counters {seen}")
            await self.check_counters()
        else:
            for name, addr in self.model.counter_addrs():
                if name.split(".")[-1] in unmodelled:
                    continue
                value = await self.read64(addr)
                if value != self.model.counter(addr):
                    self.error(f"counter {name} at 0x{addr:04x}: read {value}, model {self.model.counter(addr)}")
            await self.check_losses(seen, model, figures, lossless_ports)
            if seen["DROP_NO_FREE_CELL"]:
                self.error(f"DROP_NO_FREE_CELL {seen['DROP_NO_FREE_CELL']}")
        await self.check_idle_state(QPNS)
        unseen = [record for record in self.offered() if record.outcome is None]
        if unseen:
            self.error(f"{len(unseen)} frames never reached the model")
        if self.cnp_seen != self.model.cnp_requests:
            self.error(f"{len(self.cnp_seen)} CNP requests, model {len(self.model.cnp_requests)}")
        for key, queue in self.expected.items():
            if queue:
                self.error(f"{len(queue)} packets missing on queue {key}")
        return figures

    async def check_losses(self, seen, model, figures, lossless_ports=()):
        """Every lost packet is counted, per port, with the frames offered equal to those delivered plus the
        drop counters.

        A frame the model forwards can only be lost to a full cell queue of its port (DROP_OVERFLOW) or a full
        admission queue (DROP_OVERRUN of its port, whose sum over the ports is the global DROP_OVERRUN). A frame the model drops at admission and the block
        drops in either queue is counted there instead of under the model's reason. A frame that its cell
        queue dropped whole never reached admission, while one that was ended later was admitted first and
        keeps its count in ADMIT.
        """
        lost = [0] * self.num_ports
        for outcome in self.lost:
            lost[outcome.meta.port] += 1
        overflow_total = 0
        overrun_total = 0
        per_port = []
        for port in range(self.num_ports):
            offered = sum(1 for record in self.driver.ports[port].sent if record.outcome is not None)
            delivered = self.delivered_by_port[port]
            counted = {name: await self.read64(regs.port_stat(port, name)) for name in PORT_DROPS}
            for prio in range(8):
                for reason in regs.DROP_REASONS:
                    counted[reason] = counted.get(reason, 0) + await self.read64(
                        regs.drop_stat(8 * port + prio, reason))
            admitted = await self.read64(regs.port_stat(port, "ADMIT"))
            model_admitted = self.model.port_stats[port]["ADMIT"]
            overflow = counted["DROP_OVERFLOW"]
            overflow_total += overflow
            overrun_total += counted["DROP_OVERRUN"]
            ended = admitted - model_admitted
            per_port.append({"offered": offered, "delivered": delivered, "lost": lost[port],
                             "DROP_OVERFLOW": overflow, "DROP_OVERRUN": counted["DROP_OVERRUN"],
                             "admitted then ended": ended})
            if not 0 <= ended <= overflow:
                self.error(f"port {port}: ADMIT {admitted}, {model_admitted} delivered by the model's count, "
                           f"with {overflow} frames in DROP_OVERFLOW")
            if port in lossless_ports and lost[port]:
                self.error(f"port {port}: {lost[port]} frames lost on a port within its rate")
            if offered != delivered + sum(counted.values()):
                self.error(f"port {port}: {offered} frames offered, {delivered} delivered and "
                           f"{sum(counted.values())} counted as dropped {counted}")
        if overrun_total != seen["DROP_OVERRUN"]:
            self.error(f"per-port DROP_OVERRUN add up to {overrun_total}, global DROP_OVERRUN {seen['DROP_OVERRUN']}")
        taken = 0
        for reason in regs.DROP_REASONS:
            if seen[reason] > model[reason]:
                self.error(f"{seen[reason]} drops for {reason}, the model has {model[reason]}")
            taken += model[reason] - seen[reason]
        if len(self.lost) + taken != overflow_total + seen["DROP_OVERRUN"]:
            self.error(f"{len(self.lost)} packets lost and {taken} admission drops taken by a full queue, "
                       f"{overflow_total} in DROP_OVERFLOW and {seen['DROP_OVERRUN']} in DROP_OVERRUN")
        figures["ports"] = per_port

    def report(self, title, figures):
        self.log.info(
            "%s: %d frames offered, %d delivered, %d lost; offered %.3f Gb/s of frame bytes (%.3f Gb/s on the "
            "wire) over %.1f cycles, MAC beats over %d cycles, delivered %.3f Gb/s over %d cycles, backlog at "
            "most %d packets; counters %s; lost %s; by port %s",
            title, figures["frames"], figures["delivered"], figures["lost"], figures["offered_gbps"],
            figures["wire_gbps"], figures["wire_cycles"], figures["mac_cycles"], figures["delivered_gbps"],
            figures["host_cycles"], figures["max_backlog"], figures["counters"], figures["lost_by"],
            figures.get("ports"))

    def check_rate(self, figures):
        # The host window counts whole cycles from the first to the last beat and the wire window is exact, so
        # the host keeps up when its window is at most one cycle longer.
        window = figures["host_cycles"] - 1
        delivered = figures["delivered_gbps"] * figures["host_cycles"] / window
        if delivered < figures["offered_gbps"]:
            self.error(f"host took {delivered:.3f} Gb/s over {window} cycles, offered {figures['offered_gbps']:.3f} "
                       f"Gb/s")


class HeldCredits:
    """Keeps cr_tvalid high, returning the echoed credits and an empty return when none is owed."""

    def __init__(self, env, qpn, bound=64):
        self.env = env
        self.qpn = qpn
        self.running = True
        self.accepted = 0
        self.edges = 0
        self.worst = 0
        self.bound = bound
        self.late = []

    def _next(self):
        env = self.env
        if env.credit_queue:
            return env.credit_queue.popleft()
        return self.qpn, env.model.qps[self.qpn & 0xFFF].gen, 0

    async def run(self):
        env = self.env
        dut = env.dut
        current = self._next()
        dut.cr_tdata.value = (current[2] << 32) | (current[1] << 24) | current[0]
        dut.cr_tvalid.value = 1
        last = 0
        while self.running:
            await RisingEdge(dut.clk)
            self.edges += 1
            if int(dut.cr_tready.value):
                env.model.credit_return(*current)
                env.credits_returned += 1
                self.accepted += 1
                self.worst = max(self.worst, self.edges - last)
                last = self.edges
                current = self._next()
                bits = env.rng.randint(0, 15) << 28
                dut.cr_tdata.value = (current[2] << 32) | bits | (current[1] << 24) | current[0]
            elif self.edges - last == self.bound + 1:
                self.late.append(env.cycle)
        dut.cr_tvalid.value = 0
        if self.edges - last > self.worst:
            self.worst = self.edges - last


async def run_rate(dut, title, plans, num_ports, mac_w, wire_rate, seed, strict, max_cycles, telem=False, carve=0,
                   shared_pool=14000):
    """With telem, TELEM.EN is set on every port before the traffic, and every packet must carry a trailer. With
    carve, CARVE of every port is set to it, and the READ responses of the plans must all fit it."""
    env = RateEnv(dut, seed, num_ports, mac_w, wire_rate)

    async def body():
        await env.bring_up_rate(telem=telem, carve=carve, shared_pool=shared_pool)
        env.load(plans, seed)
        figures = await env.finish_rate(strict)
        env.report(title, figures)
        if carve:
            check_carve_rate(env, title, carve)
        if telem:
            env.log.info("%s: %d of %d packets stamped, %d host beats, %d without the trailers", title,
                         figures["stamped"], figures["delivered"], figures["host_beats"], figures["plain_beats"])
            if figures["stamped"] != figures["delivered"]:
                env.error(f"{figures['stamped']} of {figures['delivered']} packets carry a trailer with TELEM.EN "
                          f"set on every port")
        if strict:
            env.check_rate(figures)
        env.check()

    await watchdog(body(), max_cycles)


def check_carve_rate(env, title, carve):
    """Every READ response carved. The block's carve use never exceeds the model's, which releases a packet's cells
    only once the host has it, so a carve check that the model passes cannot fail in the block."""
    stats = env.model.port_stats
    admitted = [stats[port]["CARVE_ADMIT"] for port in range(env.num_ports)]
    missed = [stats[port]["CARVE_MISS"] for port in range(env.num_ports)]
    reads = sum(1 for record in env.offered() if record.outcome is not None and record.outcome.meta is not None and
                record.outcome.meta.opcode in READ_OPCODES)
    env.log.info("%s: CARVE %d a port, %d READ responses, CARVE_ADMIT by port %s, CARVE_MISS by port %s, largest "
                 "carve use %s cells", title, carve, reads, admitted, missed, env.peak_carve)
    if not sum(admitted) or sum(admitted) != reads:
        env.error(f"{sum(admitted)} of {reads} READ responses carved")


# burst tolerance runs: one KP4 port at a beat every cycle, the other three at 25 Gb/s with 65-byte frames
SHORT = 65
JUMBO = 9216
BURST_SEED = 781


ROCE_KINDS = tuple(kind for kind in KINDS if kind[0] == "roce")


def sized_frames(length, count, rng, start, kinds=KINDS):
    fitting = [kind for kind in kinds if kind_minimum(kind) <= length]
    return [build_frame(fitting[index % len(fitting)], length, start + index, rng) for index in range(count)]


async def run_burst(dut, title, length, count, strict, ports=4, kinds=KINDS, other=None):
    """Port 0 sends count frames of length at a beat every cycle, while the other ports send 65-byte frames
    at 25 Gb/s for as long, or other frames each, every port starting from an empty queue.

    Not strict, the burst is past the tolerance, and only port 0 may lose frames, each dropped whole at its
    cell queue."""
    env = RateEnv(dut, BURST_SEED, ports, 128, WIRE_25G)
    env.driver.set_rate(0, None)
    rng = random.Random(BURST_SEED)

    async def body():
        await env.bring_up_rate()
        if other is None:
            beats = -(-length // 16) * count
            slow_count = int(beats * WIRE_25G / (SHORT + WIRE_OVERHEAD)) + 8
        else:
            slow_count = other
        env.load_wire(0, sized_frames(length, count, rng, 0, kinds))
        for port in range(1, ports):
            env.load_wire(port, sized_frames(SHORT, slow_count, rng, 100000 * port, kinds))
        figures = await env.finish_rate(strict, lossless_ports=range(1, ports))
        env.report(title, figures)
        if not strict:
            check_burst_drops(env, figures)
        env.check()

    await watchdog(body(), 400000)


def check_burst_drops(env, figures):
    """Port 0 loses frames and every other port none. Each lost frame is counted in DROP_OVERFLOW of port 0 and
    in no other counter, and none was admitted before it was dropped."""
    fast, *slow = figures["ports"]
    if not fast["lost"]:
        env.error("port 0 lost no frame past the burst tolerance")
    if fast["offered"] != fast["delivered"] + fast["lost"]:
        env.error(f"port 0: {fast['offered']} frames offered, {fast['delivered']} delivered and {fast['lost']} lost")
    if fast["DROP_OVERFLOW"] != fast["lost"] or fast["DROP_OVERRUN"]:
        env.error(f"port 0: {fast['lost']} frames lost, DROP_OVERFLOW {fast['DROP_OVERFLOW']}, "
                  f"DROP_OVERRUN {fast['DROP_OVERRUN']}")
    if fast["admitted then ended"]:
        env.error(f"port 0: {fast['admitted then ended']} frames admitted and then ended, not dropped whole")
    for port, row in enumerate(slow, 1):
        if row["lost"] or row["DROP_OVERFLOW"] or row["DROP_OVERRUN"] or row["offered"] != row["delivered"]:
            env.error(f"port {port}: {row}")


# control frames between the data frames of a rate run, by kind and weight; only the first two are acted on
CONTROL_MIX = (
    ("pfc", 60), ("pfc_unicast", 14), ("pause", 7), ("other_dst", 5), ("long", 5), ("opcode", 4),
    ("tagged", 2), ("runt", 1), ("fcs", 1),
)
ACTED_KINDS = ("pfc", "pfc_unicast")


def port_mac(port):
    """Station address of a port in the rate runs with control frames."""
    return 0x02005E1000A0 | port


class ControlPlan:
    """Control frames for one port of a rate run, with the counts that the specification gives them."""

    def __init__(self, port, rng, max_time):
        self.port = port
        self.rng = rng
        self.max_time = max_time
        self.kinds = [kind for kind, _ in CONTROL_MIX]
        self.weights = [weight for _, weight in CONTROL_MIX]
        self.counts = {"PFC_RX_FRAMES": 0, "CTRL_DISCARD": 0, "DROP_RUNT": 0, "DROP_FCS": 0, "tagged": 0}
        self.xoff = [0] * 8

    def _times(self):
        times = []
        for _ in range(8):
            draw = self.rng.random()
            if draw < 0.2:
                times.append(0)
            elif draw < 0.6:
                times.append(self.rng.randint(1, 64))
            else:
                times.append(self.rng.randint(1, self.max_time))
        return times

    def make(self, kind=None):
        """One control frame as (wire, fcs_error, kind)."""
        rng = self.rng
        kind = kind or rng.choices(self.kinds, self.weights)[0]
        enables = rng.randint(0, 255)
        if rng.random() < 0.25:
            enables |= rng.randint(1, 255) << 8
        times = self._times()
        fcs_error = kind == "fcs"
        if kind == "pfc_unicast":
            wire = pfc_frame(times, enables, dst=mac_string(port_mac(self.port)))
        elif kind == "pause":
            wire = pause_frame(rng.randint(0, 0xFFFF))
        elif kind == "other_dst":
            wire = pfc_frame(times, enables, dst=mac_string(port_mac(self.port) ^ (1 << rng.randint(0, 47))))
        elif kind == "long":
            wire = pfc_frame(times, enables, length=rng.choice((65, 68, 128, 200)))
        elif kind == "opcode":
            opcode = rng.choice((0x0000, 0x0100, 0x0102, 0x0103, 0x1101))
            wire = control_frame(opcode, bytes(rng.randint(0, 255) for _ in range(18)))
        elif kind == "tagged":
            wire = pfc_frame(times, enables, length=68, tag=(rng.randint(0, 7), 100))
        elif kind == "runt":
            wire = pfc_frame(times, enables, length=rng.choice((60, 63)))
        else:
            wire = pfc_frame(times, enables, bad_fcs=fcs_error)
        self._count(kind, enables, times)
        return wire, fcs_error, kind

    def _count(self, kind, enables, times):
        if kind in ACTED_KINDS:
            self.counts["PFC_RX_FRAMES"] += 1
            for prio in range(8):
                if enables >> prio & 1 and times[prio]:
                    self.xoff[prio] += 1
        elif kind == "runt":
            self.counts["DROP_RUNT"] += 1
        elif kind == "fcs":
            self.counts["DROP_FCS"] += 1
        elif kind == "tagged":
            self.counts["tagged"] += 1
        else:
            self.counts["CTRL_DISCARD"] += 1


def minimum_roce_plan(num_ports, frames_per_port, seed, every=(8, 24), max_time=600, burst=(1, 1)):
    """Per port, minimum-size RoCEv2 frames of every RoCEv2 kind with control frames after every few, as many
    at a time as burst gives.

    Returns the plans as lists of (wire, fcs_error, kind) and the control plans with their counts. Each port
    opens and closes with the guard frames of the other rate runs, with no control frame among them.
    """
    rng = random.Random(seed)
    roce_kinds = [kind for kind in KINDS if kind[0] == "roce"]
    plans = []
    controls = []
    index = 0
    for port in range(num_ports):
        control = ControlPlan(port, random.Random(seed * 16 + port), max_time)
        plan = []
        for _ in range(GUARD_FRAMES):
            plan.append((build_frame(KINDS[0], 64, index, rng), False, "data"))
            index += 1
        gap = rng.randint(*every)
        for count in range(frames_per_port):
            plan.append((build_frame(roce_kinds[(count + port) % len(roce_kinds)], 64, index, rng), False, "data"))
            index += 1
            gap -= 1
            if gap == 0:
                for _ in range(rng.randint(*burst) if burst[1] > 1 else 1):
                    plan.append(control.make())
                gap = rng.randint(*every)
        for _ in range(GUARD_FRAMES):
            plan.append((build_frame(KINDS[0], 64, index, rng), False, "data"))
            index += 1
        plans.append(plan)
        controls.append(control)
    return plans, controls


def watch_tx_pause(env):
    """Pause reception checks on env: tx_pause against the pause timers in every cycle."""
    return PfcRx(env)


def paused_share(rx, until):
    """Share of the priority cycles, from the start of the checks to cycle until, with a tx_pause bit high."""
    nic = rx.nic
    high = 0
    for port in range(nic.num_ports):
        for prio in range(8):
            rises = nic.rises[port][prio]
            falls = nic.falls[port][prio] + [until] * (len(rises) - len(nic.falls[port][prio]))
            high += sum(fall - rise for rise, fall in zip(rises, falls))
    return high / (8 * nic.num_ports * max(until, 1))
