import random
from collections import deque
from functools import lru_cache
from itertools import compress

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import HOST_BYTES, DrivenEnv, Meta, packets, regs, watchdog
from kpmac import wire_record
from kpmodel import telem
from kprate import PortFeed

QPN = 0x00A001
LIMITED_QPN = 0x00B002
LIMIT = 8
MAC_WIDTH = {1: 512, 4: 128}
SHARED_POOL = 10000
ALPHA = 7
SEED = 907

CTAG = packets.TPID_CTAG
STAG = packets.TPID_STAG

# stimulus kinds and the verdict reason the model gives each
REASONS = {"pass": "ok", "fcs": "fcs", "icrc": "icrc", "length": "length", "ipcsum": "ipcsum"}
CHECK_COUNTERS = {"fcs": "DROP_FCS", "icrc": "DROP_ICRC", "length": "DROP_LENGTH", "ipcsum": "DROP_IPCSUM"}

# every port counter but these two is exact against the model
DERIVED_COUNTERS = ("ADMIT", "DROP_OVERRUN")
MAX_REPORTED = 40


@lru_cache(maxsize=None)
def roce_template(qpn, length, ipv, tags):
    return packets.roce_sized(qpn, length, ipv=ipv, tags=tags)


def roce_frame(qpn, length, psn, ipv=4, tags=()):
    """RoCEv2 frame of length bytes without FCS, with its own PSN and a good ICRC."""
    return packets.with_psn(roce_template(qpn, length, ipv, tags), 14 + 4 * len(tags), psn)


def roce_minimum(ipv, ntags):
    return len(packets.roce(QPN, ipv=ipv, tags=[(CTAG, 0, 1)] * ntags))


def ip_end(frame, l3off):
    if frame[l3off] >> 4 == 4:
        return l3off + int.from_bytes(frame[l3off + 2:l3off + 4], "big")
    return l3off + 40 + int.from_bytes(frame[l3off + 4:l3off + 6], "big")


def spoil(frame, kind, l3off):
    """Copy of a good frame that fails the given check and no earlier one."""
    if kind == "icrc":
        data = bytearray(frame)
        data[ip_end(frame, l3off) - 4] ^= 0x01
        return bytes(data)
    if kind == "ipcsum":
        return packets.corrupt_ipv4_checksum(frame, l3off)
    if kind == "length":
        # the IP length is moved past the frame, because a shorter one passes as padding in a minimum frame
        if frame[l3off] >> 4 == 4:
            return packets.set_ip_length(frame, l3off, len(frame) - ip_end(frame, l3off) + 2)
        data = bytearray(frame)
        payload = int.from_bytes(data[l3off + 4:l3off + 6], "big") + len(frame) - ip_end(frame, l3off) + 2
        data[l3off + 4:l3off + 6] = payload.to_bytes(2, "big")
        return bytes(data)
    return frame


class FailEnv(DrivenEnv):
    """Every port at a beat every cycle, with a scoreboard that matches each host packet to its own frame.

    The block may drop any frame at its header queue (DROP_OVERRUN), which the model does not time. Each
    queue therefore keeps its frames in arrival order, and a packet may pass over earlier frames of its queue,
    which must then be accounted for by the counters at the end.
    """

    def __init__(self, dut, seed):
        num_ports = len(dut.mac_rx_tvalid)
        super().__init__(dut, seed, num_ports, MAC_WIDTH[num_ports], None)
        self.telem_check = False
        self.credit_gap = 0
        self.feeds = [PortFeed() for _ in range(num_ports)]
        for port in range(num_ports):
            self.driver.set_source(port, self.feeds[port])
        self.oracle = None
        self.frames = [[] for _ in range(num_ports)]
        self.due = {}
        self.by_body = {}
        self.by_psn = {}
        self.passed_over = []
        self.delivered_by_port = [0] * num_ports
        self.mismatches = 0
        self.stamps = []

    # bring-up
    async def bring_up_fail(self, limited=False):
        await self.reset()
        await self.wait_init()
        await self.enable_ports((1 << self.num_ports) - 1)
        await self.write(regs.SHARED_POOL, SHARED_POOL)
        for port in range(self.num_ports):
            for prio in range(8):
                await self.write(regs.queue_reg(port, prio, regs.Q_ALPHA), ALPHA)
        await self.write(regs.COMMIT, 1)
        await self.qp_install(QPN)
        if limited:
            await self.qp_install(LIMITED_QPN, limit=LIMIT)

        # each frame is judged alone as if admitted, so its packet does not depend on drops the model
        # cannot time
        self.oracle = self.model.copy()
        self.oracle.qps[LIMITED_QPN & 0xFFF].limit = 0

    # stimulus
    def queue_frame(self, port, frame, kind="pass", fcs_error=False, limited=False):
        record = wire_record(packets.with_fcs(frame), port, fcs_error=fcs_error)
        record.kind = kind
        record.limited = limited
        record.index = len(self.frames[port])
        record.delivered = False
        self.frames[port].append(record)
        self.by_body[record.wire[:-4]] = record
        self.feeds[port].records.append(record)
        return record

    def _model_receive(self, record):
        oracle = self.oracle
        outcome = oracle.receive(record.port, record.wire, record.fcs_error)
        record.outcome = outcome
        record.first_cycle = self.cycle
        if outcome.reason != REASONS[record.kind]:
            self.error(f"{self.name(record)}: the model gives reason {outcome.reason}, the stimulus meant "
                       f"{REASONS[record.kind]}")
        if outcome.meta is not None and outcome.meta.roce:
            self.by_psn[(record.port, outcome.meta.psn)] = record
        if not outcome.forwarded:
            return
        meta = outcome.meta
        oracle.delivered(meta, outcome.cells_used)
        if meta.roce and meta.cells:
            oracle.credit_return(meta.qpn, meta.gen, meta.cells)
        self.due.setdefault((meta.port, meta.qprio), deque()).append(record)

    def _frame_end(self, port, record, cycle):
        return

    # scoreboard
    def name(self, record):
        if record is None:
            return "no frame sent"
        text = f"port {record.port} frame {record.index} ({record.kind}"
        if record.outcome is not None and record.outcome.meta is not None and record.outcome.meta.roce:
            text += f", PSN 0x{record.outcome.meta.psn:06x}"
        return text + ")"

    def mismatch(self, text):
        self.mismatches += 1
        if self.mismatches <= MAX_REPORTED:
            self.error(text)
        elif self.mismatches == MAX_REPORTED + 1:
            self.error("further host packet mismatches are counted, not reported")

    def _host_packet(self, frame):
        lanes = len(frame.tdata)
        beats = lanes // HOST_BYTES
        data = bytes(compress(frame.tdata, frame.tkeep))
        tuser = [frame.tuser[beat * HOST_BYTES] for beat in range(beats)]
        meta = Meta.unpack(tuser[0], tuser[-1])
        self.received += 1
        label = f"cycle {self.cycle}: host packet {self.received} (port {meta.port}, priority {meta.qprio})"

        # fields and framing
        meta_mask = (1 << (telem.TUSER_BIT + 1)) - 1
        for index, value in enumerate(tuser):
            allowed = (meta_mask if index == 0 else 0) | ((1 << 95) if index == beats - 1 else 0)
            if value & ~allowed:
                self.mismatch(f"{label}: tuser 0x{value:x} on beat {index} has bits outside its fields")
        for beat in range(beats - 1):
            if not all(frame.tkeep[beat * HOST_BYTES:(beat + 1) * HOST_BYTES]):
                self.mismatch(f"{label}: partial tkeep before the last beat")
        body = data
        if meta.telem:
            body = data[:meta.length]
            if len(data) != meta.length + telem.TRAILER_BYTES:
                self.mismatch(f"{label}: {len(data)} bytes with a trailer and a length field of {meta.length}")
            else:
                self.stamps.append((meta, telem.parse_trailer(data[meta.length:])))

        # the host gives back what the metadata charges, whichever frame it came from
        if meta.roce and meta.cells:
            self.credit_queue.append((meta.qpn, meta.gen, meta.cells))

        queue = self.due.get((meta.port, meta.qprio), deque())
        match = next((position for position, record in enumerate(queue)
                      if record.outcome.meta == meta and record.outcome.data == body), None)
        if match is None:
            self.mismatch(self.explain(label, meta, body))
            return
        for _ in range(match):
            self.passed_over.append(queue.popleft())
        record = queue.popleft()
        record.delivered = True
        self.delivered_by_port[meta.port] += 1

    def explain(self, label, meta, body):
        owner = self.by_body.get(body)
        named = self.by_psn.get((meta.port, meta.psn)) if meta.roce else None
        text = f"{label}, {len(body)} bytes, matches no frame still due on its queue"
        if owner is None:
            return text + f": its bytes are those of no frame sent, its metadata names {self.name(named)}"
        if owner.kind != "pass":
            return text + f": it is {self.name(owner)}, which failed its {owner.kind} check"
        if owner.delivered:
            return text + f": {self.name(owner)} was delivered before"
        if owner in self.passed_over:
            return text + f": {self.name(owner)} arrives after a later frame of its queue"
        wanted = owner.outcome.meta
        fields = [f"{field} {getattr(meta, field)} for {getattr(wanted, field)}"
                  for field in ("port", "qprio", "length", "roce", "qpn", "gen", "opcode", "psn", "cein", "mark",
                                "cells", "aprio", "ecc") if getattr(meta, field) != getattr(wanted, field)]
        return text + f": it has the bytes of {self.name(owner)} and the metadata of {self.name(named)} " + \
            f"({', '.join(fields)})"

    # end of traffic
    async def settle(self, quiet_cycles=3000):
        """Waits until the MAC has sent everything and the host has fallen quiet, then for the credits."""
        while any(feed.pending() for feed in self.feeds) or self.driver.busy():
            await ClockCycles(self.dut.clk, 16)
        last_beat = self.cycle
        last_seen = self.received
        quiet_since = self.cycle
        while True:
            await ClockCycles(self.dut.clk, 64)
            if self.received != last_seen:
                last_seen = self.received
                quiet_since = self.cycle
            if self.credit_queue or not self.host.idle():
                continue
            if not any(self.due.values()) and self.cycle - last_beat > 2000:
                break
            if self.cycle - quiet_since > quiet_cycles:
                break
        await ClockCycles(self.dut.clk, 300)

    def undelivered(self, port):
        left = [record for (queue_port, _), queue in self.due.items() if queue_port == port for record in queue]
        return [record for record in self.passed_over if record.port == port] + left

    async def check_empty(self, when):
        for name, addr in (("BUF_USED", regs.BUF_USED), ("CHARGED", regs.CHARGED),
                           ("SHARED_USED", regs.SHARED_USED)):
            value = await self.read(addr)
            if value:
                self.error(f"{when}: {name} is {value}")
        for port in range(self.num_ports):
            value = await self.read(regs.port_reg(port, regs.P_CARVE_USED))
            if value:
                self.error(f"{when}: CARVE_USED of port {port} is {value}")
        for qpn, limit in ((QPN, 0), (LIMITED_QPN, LIMIT)):
            model = self.model.qps[qpn & 0xFFF]
            if not model.valid:
                continue
            seen = await self.qp_read(qpn & 0xFFF)
            wanted = {"valid": True, "tag": qpn >> 12, "gen": model.gen, "limit": limit, "occ": 0}
            for field, value in wanted.items():
                if getattr(seen, field) != value:
                    self.error(f"{when}: QP 0x{qpn:06x} {field} reads {getattr(seen, field)}, expected {value}")

    async def probe_queues(self):
        """One tagged frame into every queue with TELEM.EN set, whose trailer shows the queue empty."""
        for port in range(self.num_ports):
            await self.telem_enable(port)
        pcp_map = self.oracle.port_cfg(0, regs.P_PCP_MAP)
        pcp_of = {(pcp_map >> (3 * pcp)) & 7: pcp for pcp in range(8)}
        self.stamps.clear()
        for prio in range(8):
            records = []
            for port in range(self.num_ports):
                psn = 0xF00000 | (port << 8) | prio
                tags = ((CTAG, pcp_of[prio], 5),)
                records.append(self.queue_frame(port, roce_frame(QPN, 100, psn, tags=tags)))
            start = self.cycle
            while not all(record.delivered for record in records) and self.cycle - start < 4000:
                await ClockCycles(self.dut.clk, 16)
            for record in records:
                if not record.delivered:
                    self.error(f"queue probe {self.name(record)} of priority {prio} was not delivered")
        await ClockCycles(self.dut.clk, 300)
        for meta, trailer in self.stamps:
            if trailer.enq or trailer.deq or trailer.reserved:
                self.error(f"queue ({meta.port}, {meta.aprio}) probe: ENQ_DEPTH {trailer.enq}, DEQ_DEPTH "
                           f"{trailer.deq}, reserved 0x{trailer.reserved:x} with nothing else in the block")
        if len(self.stamps) != 8 * self.num_ports:
            self.error(f"{len(self.stamps)} queue probes carried a trailer, {8 * self.num_ports} sent")

    async def check_accounts(self):
        """Per port, every frame sent is delivered or accounted for by the counters."""
        overrun_total = 0
        for port in range(self.num_ports):
            counted = {name: await self.read64(regs.port_stat(port, name)) for name in regs.PORT_STATS}
            for name, value in counted.items():
                if name not in DERIVED_COUNTERS and value != self.oracle.port_stats[port][name]:
                    self.error(f"port {port} {name}: read {value}, model {self.oracle.port_stats[port][name]}")
            queue_drops = dict.fromkeys(regs.DROP_REASONS, 0)
            for prio in range(8):
                for reason in regs.DROP_REASONS:
                    queue_drops[reason] += await self.read64(regs.drop_stat(8 * port + prio, reason))
            for reason in ("POOL", "CAP", "DROPMODE"):
                if queue_drops[reason]:
                    self.error(f"port {port}: {queue_drops[reason]} frames dropped for {reason}")

            records = self.frames[port]
            passing = sum(1 for record in records if record.kind == "pass")
            failing = len(records) - passing
            delivered = self.delivered_by_port[port]
            missing = self.undelivered(port)
            limited_missing = sum(1 for record in missing if record.limited)
            overrun = counted["DROP_OVERRUN"]
            overrun_total += overrun
            limit_drops = queue_drops["QPLIMIT"]
            self.log.info("port %d: %d frames, %d passing, %d delivered, %d missing (%d of the limited QP), "
                          "DROP_OVERRUN %d, QPLIMIT %d, ADMIT %d, %s", port, len(records), passing, delivered,
                          len(missing), limited_missing, overrun, limit_drops, counted["ADMIT"],
                          {name: counted[name] for name in CHECK_COUNTERS.values()})
            if delivered + len(missing) != passing:
                self.error(f"port {port}: {delivered} delivered and {len(missing)} missing of {passing} passing "
                           "frames")

            # split of the header queue and QP limit drops between passing and failing frames
            if limit_drops > limited_missing:
                self.error(f"port {port}: {limit_drops} QPLIMIT drops with {limited_missing} frames of the "
                           "limited QP missing")
            overrun_passing = len(missing) - limit_drops
            overrun_failing = overrun - overrun_passing
            if overrun_passing > overrun:
                self.error(f"port {port}: {len(missing)} passing frames missing, accounted for by only "
                           f"{limit_drops} QPLIMIT and {overrun} DROP_OVERRUN drops")
            elif overrun_failing > failing:
                self.error(f"port {port}: DROP_OVERRUN {overrun} exceeds the {overrun_passing} missing passing "
                           f"frames and the {failing} failing frames")
            admitted = delivered + failing - max(overrun_failing, 0)
            if counted["ADMIT"] != admitted:
                self.error(f"port {port}: ADMIT {counted['ADMIT']}, but {delivered} delivered frames and "
                           f"{failing} failing frames less {max(overrun_failing, 0)} overrun make {admitted}")

        for name in regs.GLOBAL_STATS:
            value = await self.read64(regs.global_stat(name))
            if name == "HOST_PKTS":
                wanted = self.received
            elif name == "DROP_OVERRUN":
                wanted = overrun_total
            else:
                wanted = self.oracle.global_stats[name]
            if value != wanted:
                self.error(f"global {name}: read {value}, expected {wanted}")
        status = await self.read(regs.INT_STATUS)
        if status:
            self.error(f"INT_STATUS 0x{status:02x}")

    async def finish_fail(self):
        total = sum(len(records) for records in self.frames)
        self.log.info("%d frames queued at cycle %d", total, self.cycle)
        await self.settle()
        await self.check_empty("after the traffic")
        await self.probe_queues()
        await self.settle()
        await self.check_empty("after the queue probes")
        await self.check_accounts()
        total = sum(len(records) for records in self.frames)
        self.log.info("%d frames sent, %d packets delivered, %d host packet mismatches", total, self.received,
                      self.mismatches)
        self.check()


# input A: 124-byte RoCEv2 frames, every one with tuser set on its last beat
async def run_all_fcs(dut, count=600, length=124):
    env = FailEnv(dut, SEED)

    async def body():
        await env.bring_up_fail()
        for port in range(env.num_ports):
            for index in range(count):
                frame = roce_frame(QPN, length, (port << 16) | index)
                env.queue_frame(port, frame, kind="fcs", fcs_error=True)
        await env.finish_fail()

    await watchdog(body(), 120000)


# input B: minimum RoCEv2 frames, every third failing by FCS and by ICRC in turn
async def run_third_failing(dut, count):
    env = FailEnv(dut, SEED + 1)

    async def body():
        await env.bring_up_fail()
        for port in range(env.num_ports):
            failed = 0
            for index in range(count):
                frame = roce_frame(QPN, 60, (port << 16) | index)
                if index % 3 != 2:
                    env.queue_frame(port, frame)
                elif failed % 2 == 0:
                    env.queue_frame(port, frame, kind="fcs", fcs_error=True)
                    failed += 1
                else:
                    env.queue_frame(port, spoil(frame, "icrc", 14), kind="icrc")
                    failed += 1
        await env.finish_fail()

    await watchdog(body(), 200000)


def random_length(rng, whole_cells):
    """Wire length with FCS: mostly one or two cells, some short frames of several cells, a few long ones."""
    draw = rng.random()
    if draw < 0.35:
        length = 64
    elif draw < 0.65:
        length = rng.randint(65, 128)
    elif draw < 0.95:
        length = rng.randint(129, 600)
    else:
        length = rng.randint(1500, 9216)
    if whole_cells:
        length = min(-(-length // 64) * 64, 9216)
    return length


def random_frame(rng, port, index, whole_cells, wire_len=None, failing=None, plain=False):
    """(frame without FCS, kind, fcs_error, limited) of the random mix; a plain frame is untagged IPv4."""
    wire_len = wire_len or random_length(rng, whole_cells)
    ntags = 0 if plain else rng.choice((0, 0, 0, 1, 2))
    tags = tuple((STAG if ntags == 2 and position == 0 else CTAG, rng.randint(0, 7), 100 + position)
                 for position in range(ntags))
    l3off = 14 + 4 * ntags
    psn = (port << 16) | index
    draw = 1.0 if failing is not None else rng.random()

    if draw < 0.12:
        stamp = psn.to_bytes(4, "big")
        if rng.random() < 0.6:
            ipv = rng.choice((4, 6))
            room = wire_len - 4 - len(packets.udp_ip(ipv=ipv, tags=tags))
            if room >= 4:
                payload = stamp + bytes((index + 5 * i) & 0xFF for i in range(room - 4))
                frame = packets.udp_ip(payload, ipv=ipv, tags=tags, pad_to=wire_len - 4)
                kind = "pass"
                if ipv == 4 and rng.random() < 0.2:
                    kind = "ipcsum"
                    frame = spoil(frame, kind, l3off)
                fcs_error = rng.random() < 0.1
                return frame, "fcs" if fcs_error else kind, fcs_error, False
        frame = packets.raw_l2(wire_len - 4, tags=tags, seed=index)
        frame = frame[:l3off] + stamp + frame[l3off + 4:]
        fcs_error = rng.random() < 0.1
        return frame, "fcs" if fcs_error else "pass", fcs_error, False

    ipv = 4 if plain else rng.choice((4, 6))
    length = max(wire_len - 4, roce_minimum(ipv, ntags))
    if whole_cells:
        length = -(-(length + 4) // 64) * 64 - 4
    if draw < 0.25:
        return roce_frame(LIMITED_QPN, length, psn, ipv, tags), "pass", False, True
    frame = roce_frame(QPN, length, psn, ipv, tags)
    spoiled = rng.random() < 0.2 if failing is None else failing
    if spoiled:
        kind = rng.choice(("fcs", "icrc", "length", "ipcsum") if ipv == 4 else ("fcs", "icrc", "length"))
        if kind == "fcs":
            return frame, kind, True, False
        return spoil(frame, kind, l3off), kind, False, False
    return frame, "pass", False, False


def random_schedule(rng, cycles):
    """Phases shared by every port: (kind, beats, failing share), a mix phase and a run of short frames in turn."""
    schedule = []
    total = 0
    while total < cycles:
        mix = rng.randint(500, 3000)
        run = rng.randint(100, 1500)
        schedule += [("mix", mix, 0.0), ("run", run, rng.uniform(0.2, 0.6))]
        total += mix + run
    return schedule


def random_plan(rng, port, schedule, whole_cells, beat_bytes):
    """Frames of one port that fill each phase's beats, so that the ports meet the runs together."""
    plan = []
    for kind, beats, share in schedule:
        used = 0
        while used < beats:
            if kind == "run":
                # one-cell frames are untagged IPv4, the only RoCEv2 frames that fit a cell
                plain = rng.random() < 0.8
                wire_len = 64 if plain else rng.randint(65, 128)
                if whole_cells:
                    wire_len = -(-wire_len // 64) * 64
                item = random_frame(rng, port, len(plan), whole_cells, wire_len, rng.random() < share, plain)
            else:
                room = (beats - used) * beat_bytes
                wire_len = random_length(rng, whole_cells)
                if wire_len > room:
                    wire_len = max(room // 64 * 64 if whole_cells else room, 64)
                item = random_frame(rng, port, len(plan), whole_cells, wire_len)
            used += -(-(len(item[0]) + 4) // beat_bytes)
            plan.append(item)
    return plan


async def run_random(dut, cycles, seed=SEED):
    env = FailEnv(dut, seed + 2)
    schedule = random_schedule(random.Random(seed + 2), cycles)
    # KP4 takes lengths of whole cells only, whose bursts its cell queues take without a limit
    whole_cells = env.num_ports > 1

    async def body():
        await env.bring_up_fail(limited=True)
        for port in range(env.num_ports):
            rng = random.Random(seed * 16 + port)
            for frame, kind, fcs_error, limited in random_plan(rng, port, schedule, whole_cells,
                                                               env.driver.beat_bytes):
                env.queue_frame(port, frame, kind=kind, fcs_error=fcs_error, limited=limited)
        kinds = {}
        for records in env.frames:
            for record in records:
                key = "limited" if record.limited else record.kind
                kinds[key] = kinds.get(key, 0) + 1
        env.log.info("random mix by kind: %s", kinds)
        await env.finish_fail()

    await watchdog(body(), 600000)


@cocotb.test()
async def fcs_every_frame(dut):
    """600 two-cell RoCEv2 frames on every port at a beat every cycle, each with an FCS error."""
    await run_all_fcs(dut)


@cocotb.test()
async def fcs_every_short_frame(dut):
    """2,000 one-cell RoCEv2 frames on every port at a beat every cycle, each with an FCS error, so that a rolled-back
    chain can complete in every cycle."""
    await run_all_fcs(dut, 2000, 60)


@cocotb.test()
async def every_third_failing(dut):
    """One-cell RoCEv2 frames on every port at a beat every cycle, every third failing its FCS or ICRC."""
    await run_third_failing(dut, 3000 if len(dut.mac_rx_tvalid) == 1 else 1500)


@cocotb.test()
async def random_failing_mix(dut):
    """Seeded mix of lengths, tags, failing, non-RoCE and QP-limited frames on every port at a beat every cycle."""
    await run_random(dut, 40000)


@cocotb.test()
async def random_failing_mix_seed_23(dut):
    """The same mix at a second seed, at which new cells that do not avoid the bank of the rollback list's tail keep
    a chain from its splice until the rollback queue fills."""
    await run_random(dut, 40000, 23)
