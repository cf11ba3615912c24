import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv
from kpenv import RESP_OKAY, packets, random_pause, regs, watchdog
from kpmodel import parse_header, telem
from kpmodel.model import CAP_MARGIN, NUM_CELLS, ceil_div
from test_top_telem import reset_now

# per port, the requester QP that READ responses come to and a QP of other traffic
READER_QPNS = (0x000C01, 0x000C02, 0x010C03, 0x000C04)
OTHER_QPNS = (0x000C11, 0x000C12, 0x000C13, 0x000C14)
# the filler is received on priority 6 and scheduled from the strict priority 7, all of it in its floor
FILLER_QPN = 0x000C7F
FILLER_PRIO = 7
FILLER_PCP = 6
FILLER_LENGTH = 9000
FILLER_FLOOR = 160
NON_ROCE_PRIO = 2
LOSSLESS_PRIO = 3
CAP = NUM_CELLS - CAP_MARGIN
MAX_FRAME = 9216
# the host output may read this many cells of a stalled host ahead, which releases them early
HOST_AHEAD = 16
CARVES = {1: (400,), 4: (400, 360, 440, 380)}
JUMBO = 9000
READ_OP = packets.OP_RC_READ_ONLY


def tag(pcp):
    return ((packets.TPID_CTAG, pcp, 10 + pcp),)


def frame_of(qpn, length, psn=0, pcp=None, opcode=packets.OP_RC_SEND_ONLY, **fields):
    tags = tag(pcp) if pcp is not None else ()
    return packets.roce_sized(qpn, length, psn=psn, tags=tags, opcode=opcode, **fields)


def response(port, length, psn=0, pcp=None, opcode=READ_OP, **fields):
    return frame_of(READER_QPNS[port], length, psn, pcp, opcode, **fields)


def send(port, length, psn=0, pcp=None, opcode=packets.OP_RC_SEND_ONLY, **fields):
    return frame_of(OTHER_QPNS[port], length, psn, pcp, opcode, **fields)


def charge(length):
    """Cells charged to an untagged RoCEv2 frame of length bytes without FCS."""
    return ceil_div(max(length, 60) + 4, 64)


def opcode_of(record):
    return parse_header(record.wire[:128]).opcode


def charge_of(frame):
    """Cells charged to an IP frame without FCS, by the charge rule of Classification."""
    hdr = parse_header(frame[:128])
    return ceil_div(max(hdr.l3off + hdr.ip_len, 60 + 4 * hdr.ntags) + 4, 64)


def held_bound(num_ports):
    return 2 * num_ports * ceil_div(MAX_FRAME, 64)


class CarveEnv(PortsEnv):
    """Every port of either build, with a READ response carve on each and a filler to hold the host output."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.carves = CARVES[self.num_ports]
        self.transitions = []
        self.blocked = False
        self.rng = random.Random(seed)

    async def start(self, carves=None, shared_pool=2000, alpha=3, floor=16, lossless=False, headroom=0, xoff=0x7FFF,
                    xon=0, queue_regs=None, port_regs=None, global_regs=None):
        ports = self.num_ports
        self.carves = tuple(self.carves if carves is None else carves)
        self.lossless = lossless
        cfg = NON_ROCE_PRIO << 1
        if lossless:
            cfg |= 1 << (8 + LOSSLESS_PRIO)
        all_port_regs = {regs.P_CFG: cfg, regs.P_HEADROOM: headroom, regs.P_CARVE: lambda port: self.carves[port]}
        all_port_regs.update(port_regs or {})
        all_queue_regs = {(0, FILLER_PCP, regs.Q_FLOOR): FILLER_FLOOR}
        for port in range(ports):
            all_queue_regs[(port, LOSSLESS_PRIO, regs.Q_XOFF)] = xoff
            all_queue_regs[(port, LOSSLESS_PRIO, regs.Q_XON)] = xon
        all_queue_regs.update(queue_regs or {})
        all_global_regs = {regs.STRICT_MASK: 1 << FILLER_PRIO}
        all_global_regs.update(global_regs or {})
        await self.bring_up(qpns=READER_QPNS[:ports] + OTHER_QPNS[:ports], shared_pool=shared_pool, alpha=alpha,
                            floor=floor, port_regs=all_port_regs, queue_regs=all_queue_regs,
                            global_regs=all_global_regs)
        await self.qp_install(FILLER_QPN, ovr_en=True, ovr_prio=FILLER_PRIO)
        self.model.pfc_listener = self._transition
        self.transitions = []

    def _transition(self, port, prio, state):
        self.transitions.append((self.cycle, port, prio, state))

    def qpns(self):
        return READER_QPNS[:self.num_ports] + OTHER_QPNS[:self.num_ports]

    # host output
    async def block_output(self):
        """Host stalled with its output full of the filler's cells, so that no other queue is read."""
        self.host.pause = True
        self.credit_hold = True
        self.blocked = True
        self.queue_frame(frame_of(FILLER_QPN, FILLER_LENGTH, pcp=FILLER_PCP), 0)
        await self.wait_idle()
        await ClockCycles(self.dut.clk, 100)

    async def release_output(self, busy=0.0):
        if busy:
            self.host.set_pause_generator(random_pause(self.rng, busy))
        self.host.pause = False
        self.credit_hold = False
        self.blocked = False
        await self.wait_host(0)
        self.host.clear_pause_generator()

    async def wait_host(self, limit, quiet_cycles=20000):
        """Waits until at most limit packets are on their way to the host, or the host has seen nothing for
        quiet_cycles."""
        seen = self.received
        since = self.cycle
        while self.pending() > limit:
            await ClockCycles(self.dut.clk, 32)
            if self.received != seen:
                seen = self.received
                since = self.cycle
            elif self.cycle - since > quiet_cycles:
                self.error(f"{self.pending()} packets still expected after {quiet_cycles} quiet cycles")
                return

    async def settle(self, cycles=None):
        """Every frame has left the MAC and has been decided."""
        await self.wait_idle()
        await ClockCycles(self.dut.clk, cycles or telem.DECIDE_CYCLES[self.num_ports] + 100)

    def mark_drain(self):
        for queue in self.expected.values():
            for outcome in queue:
                if outcome.meta.qpn != FILLER_QPN:
                    outcome.exact.add("deq")

    # checks
    async def check_pools(self, label):
        """CHARGED, SHARED_USED and every CARVE_USED against the model, with arrivals settled and the host
        output either empty or full of the filler, whose early reads leave its floor only."""
        model = self.model
        charged = await self.read(regs.CHARGED)
        low = model.charged_total - (HOST_AHEAD if self.blocked else 0)
        if not low <= charged <= model.charged_total:
            self.error(f"{label}: CHARGED {charged}, the model gives {low} to {model.charged_total}")
        shared = await self.read(regs.SHARED_USED)
        if shared != model.shared_total:
            self.error(f"{label}: SHARED_USED {shared}, model {model.shared_total}")
        for port in range(self.num_ports):
            used = await self.read(regs.port_reg(port, regs.P_CARVE_USED))
            if used != model.carve_port_used[port]:
                self.error(f"{label}: CARVE_USED of port {port} {used}, model {model.carve_port_used[port]}")

    def expect_carved(self, records, label, carved=True):
        for record in records:
            outcome = record.outcome
            if outcome is None or outcome.carved != carved or (carved and not outcome.admitted):
                reason = None if outcome is None else outcome.reason
                self.error(f"{label}: a READ response on port {record.port} is "
                           f"{'not ' if carved else ''}carved by the model ({reason})")

    def pfc_events(self, port, prio):
        """(cycle, paused) of every PFC frame of the port that carries the priority."""
        events = []
        for cycle, frame in self.port_pfc[port]:
            if frame["enables"] >> prio & 1:
                events.append((cycle, bool(frame["times"][prio])))
        return events

    def count_pfc(self):
        for port in range(self.num_ports):
            for _, frame in self.port_pfc[port]:
                name = "PFC_XOFF_FRAMES" if any(frame["times"]) else "PFC_XON_FRAMES"
                self.model.port_stats[port][name] += 1
            self.port_pfc[port] = []

    async def check_interrupts(self):
        status = await self.read(regs.INT_STATUS)
        if status != self.model.int_status:
            self.error(f"INT_STATUS 0x{status:02x}, model 0x{self.model.int_status:02x}")
        await self.write(regs.INT_STATUS, regs.INT_CAUSES)
        self.model.int_status = 0

    async def finish_carve(self):
        await self.wait_idle()
        await self.drain()
        await ClockCycles(self.dut.clk, 300)
        self.count_pfc()
        pfc = self.lossless
        await self.check_interrupts()
        await self.check_pools("after the drain")
        await self.finish_ports(qpns=self.qpns(), expect_pfc=pfc)


async def on_each_port(env, make, count):
    """count frames of make(port, index) on every port, each port in turn, each decided before the next port
    starts, so that the decisions of different ports come in the model's order."""
    records = []
    for port in range(env.num_ports):
        for index in range(count):
            frame = make(port, index)
            if frame is not None:
                records.append(env.queue_frame(frame, port))
        await env.settle()
    return records


@cocotb.test()
async def storage_within_carve(dut):
    """Lossy SENDs and WRITEs of other QPs fill the shared pool and pause the lossless priority while READ
    responses within the carve arrive on a lossy and a lossless priority: no READ response is dropped."""
    env = CarveEnv(dut, seed=901)
    ports = env.num_ports

    async def body():
        await env.start(shared_pool=300 * ports, lossless=True, headroom=150, xoff=60, xon=20)
        env.keep_delivered = True
        await env.block_output()

        def mixed(port, index):
            pick = index % 4
            if pick == 0:
                return response(port, 1000, psn=index)
            if pick == 1:
                return send(port, 1500, psn=index)
            if pick == 2:
                return response(port, 1000, psn=index, pcp=LOSSLESS_PRIO)
            return send(port, 1500, psn=index, pcp=LOSSLESS_PRIO, opcode=packets.OP_RC_WRITE_ONLY)

        records = await on_each_port(env, mixed, 40)
        await env.settle()
        reads = [record for record in records if opcode_of(record) == READ_OP]
        env.expect_carved(reads, "storage")
        dropped = sum(env.model.drop_stats[qid]["POOL"] for qid in range(8 * ports))
        if not dropped:
            env.error("no SEND or WRITE was dropped, so the shared pool never filled")
        await env.check_pools("shared pool full")
        for port in range(ports):
            xoff = [state for _, source, prio, state in env.transitions if source == port and prio == LOSSLESS_PRIO]
            seen = [paused for _, paused in env.pfc_events(port, LOSSLESS_PRIO)]
            if not xoff or xoff != [True] or seen[:1] != [True]:
                env.error(f"port {port}: model XOFF changes {xoff}, PFC frames {seen}")
            for prio in range(8):
                if prio != LOSSLESS_PRIO and env.pfc_events(port, prio):
                    env.error(f"port {port}: PFC frames carry priority {prio}")

        await env.release_output()
        await ClockCycles(dut.clk, 200)
        for port in range(ports):
            delivered = sum(1 for meta, _ in env.delivered if meta.port == port and meta.opcode == READ_OP)
            if delivered != 20:
                env.error(f"port {port}: {delivered} READ responses delivered, 20 sent")
            events = env.pfc_events(port, LOSSLESS_PRIO)
            if not events or events[-1][1]:
                env.error(f"port {port}: no XON after the drain")
        await env.finish_carve()

    await watchdog(body(), 2000000)


@cocotb.test()
async def beyond_the_carve(dut):
    """A READ response that does not fit the carve is counted in CARVE_MISS and takes the ordinary checks: it
    is charged to the shared pool and its QP, or dropped by the pool check; with CARVE at 0 nothing misses."""
    env = CarveEnv(dut, seed=902)
    ports = env.num_ports
    carves = (40, 35, 46, 45)[:ports]

    async def body():
        await env.start(carves=carves, shared_pool=200 * ports)
        await env.block_output()
        first = await on_each_port(env, lambda port, index: response(port, 1000, psn=index), 3)
        await env.settle()
        for port in range(ports):
            outcomes = [record.outcome for record in first if record.port == port]
            if [outcome.carved for outcome in outcomes] != [True, True, False] or not outcomes[2].forwarded:
                env.error(f"port {port}: the model carves {[outcome.carved for outcome in outcomes]}")
            if env.model.port_stats[port]["CARVE_MISS"] != 1:
                env.error(f"port {port}: the model counts {env.model.port_stats[port]['CARVE_MISS']} misses")
        await env.check_pools("third response missed")

        # the shared pool full, then a miss dropped by the pool check
        await on_each_port(env, lambda port, index: send(port, 1500, psn=10 + index), 20)
        last = await on_each_port(env, lambda port, index: response(port, 1000, psn=20 + index), 1)
        await env.settle()
        for record in last:
            if record.outcome.reason != "POOL":
                env.error(f"port {record.port}: a miss into a full shared pool is {record.outcome.reason}")
        await env.check_pools("miss dropped")
        for port in range(ports):
            entry = await env.qp_read(READER_QPNS[port] & 0xFFF)
            if entry.occ != env.model.qp(READER_QPNS[port]).occ or entry.occ != charge(1000):
                env.error(f"port {port}: QP occupancy {entry.occ}, only the admitted miss of {charge(1000)} cells "
                          "counts")

        # CARVE cleared in the shadow only, where it leaves the misses counted, then committed: READ responses
        # go to the ordinary checks and count no miss
        for port in range(ports):
            await env.write(regs.port_reg(port, regs.P_CARVE), 0)
        before = [env.model.port_stats[port]["CARVE_MISS"] for port in range(ports)]
        await on_each_port(env, lambda port, index: response(port, 1000, psn=30 + index), 1)
        for port in range(ports):
            if env.model.port_stats[port]["CARVE_MISS"] != before[port] + 1:
                env.error(f"port {port}: the model counts no miss under the CARVE still active")
        await env.write(regs.COMMIT, 1)
        await on_each_port(env, lambda port, index: response(port, 200, psn=40 + index), 2)
        await env.settle()
        await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 1500000)


async def inside_frames(env, records, beat, action):
    """Runs action once every record has sent beat beats, and checks that each was still arriving after it."""
    while any(len(record.beat_cycles) < beat for record in records):
        await RisingEdge(env.dut.clk)
    await action()
    done = env.cycle
    for record in records:
        while record.end_cycle is None:
            await RisingEdge(env.dut.clk)
        if record.end_cycle <= done:
            env.error(f"port {record.port}: the action did not end inside the jumbo READ response")


@cocotb.test()
async def carve_lowered_and_cleared(dut):
    """CARVE lowered below CARVE_USED, and later cleared, by a COMMIT that lands while a carved jumbo response
    is still arriving and others wait in the buffer: they stay carved, the port's READ responses miss while
    CARVE_USED exceeds CARVE, and the counters drain to zero exactly."""
    env = CarveEnv(dut, seed=903)
    ports = env.num_ports

    async def body():
        await env.start()
        for new_carve in (50, 0):
            for port in range(ports):
                await env.write(regs.port_reg(port, regs.P_CARVE), env.carves[port])
            await env.write(regs.COMMIT, 1)
            await env.block_output()
            await on_each_port(env, lambda port, index: response(port, 1000, psn=index), 6)
            for port in range(ports):
                await env.write(regs.port_reg(port, regs.P_CARVE), new_carve)
            jumbos = [env.queue_frame(response(port, JUMBO, psn=50), port) for port in range(ports)]
            await inside_frames(env, jumbos, 40, lambda: env.write(regs.COMMIT, 1))
            await env.settle()
            env.expect_carved(jumbos, f"jumbo across the commit of CARVE {new_carve}")
            await env.check_pools(f"CARVE lowered to {new_carve}")
            for port in range(ports):
                used = await env.read(regs.port_reg(port, regs.P_CARVE_USED))
                if used <= new_carve:
                    env.error(f"port {port}: CARVE_USED {used} is not above the new CARVE {new_carve}")

            # every READ response misses while the old charge drains, and counts only while CARVE is not 0
            misses = await on_each_port(env, lambda port, index: response(port, 300, psn=60 + index), 2)
            await env.settle()
            env.expect_carved(misses, "while CARVE_USED exceeds CARVE", carved=False)
            await env.release_output()
            await env.check_pools(f"drained after CARVE {new_carve}")
            if new_carve:
                again = await on_each_port(env, lambda port, index: response(port, 1000, psn=70 + index), 2)
                await env.settle()
                env.expect_carved(again, "after the drain")
                await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 2000000)


@cocotb.test()
async def icrc_failure_of_carved_jumbo(dut):
    """A carved jumbo READ response that fails its ICRC after its cells are written: its charge leaves the
    carve, the QP occupancy never moves, and a QP removed meanwhile counts no UNCH_GEN_MISMATCH."""
    env = CarveEnv(dut, seed=904)
    ports = env.num_ports

    async def snapshot():
        # the failed frames of every port return their cells one a cycle after their verdicts
        await ClockCycles(env.dut.clk, telem.DECIDE_CYCLES[ports] + ports * charge(JUMBO) + 300)
        used = await env.read(regs.BUF_USED)
        charged = await env.read(regs.CHARGED)
        carve = [await env.read(regs.port_reg(port, regs.P_CARVE_USED)) for port in range(ports)]
        occ = [(await env.qp_read(qpn & 0xFFF)).occ for qpn in READER_QPNS[:ports]]
        return used, charged, carve, occ

    async def body():
        await env.start()
        await env.block_output()
        await on_each_port(env, lambda port, index: response(port, 1000, psn=index), 2)
        await on_each_port(env, lambda port, index: send(port, 700, psn=index), 1)
        await env.settle()
        before = await snapshot()

        for remove in (False, True):
            bad = [env.queue_frame(response(port, JUMBO, psn=50, bad_icrc=True), port) for port in range(ports)]
            during = [None]

            async def look():
                during[0] = [await env.read(regs.port_reg(port, regs.P_CARVE_USED)) for port in range(ports)]
                if remove:
                    await env.qp_remove(READER_QPNS[0])

            await inside_frames(env, bad, 20 if ports == 1 else 100, look)
            env.expect_carved(bad, "bad ICRC")
            for port in range(ports):
                wanted = before[2][port] + charge(JUMBO)
                if during[0][port] != wanted:
                    env.error(f"port {port}: CARVE_USED {during[0][port]} inside the failing frame, {wanted} "
                              "expected")
            after = await snapshot()
            if remove:
                await env.qp_install(READER_QPNS[0])
            env.log.info("BUF_USED, CHARGED, CARVE_USED, QP occupancy before %s, after %s", before, after)
            if after != before:
                env.error(f"after the failed frame (QP removed {remove}): {after}, {before} before")
        await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 2000000)


@cocotb.test()
async def pfc_view_carved_xoff_xon(dut):
    """The PFC view (review C6): a carved enqueue that would take the lossless queue over XOFF if carved cells
    counted sends no XOFF, and the release of carved packets that would bring XON sends none. The responses
    are scheduled from another priority by their QP's override, so they leave while the queue's own packets
    stay, and are charged to the accounting queue."""
    env = CarveEnv(dut, seed=905)
    ports = env.num_ports
    quantum = regs.DRR_QUANTUM + 4 * LOSSLESS_PRIO

    async def body():
        await env.start(lossless=True, floor=16, xoff=40, xon=20, headroom=400, global_regs={quantum: 0})
        for port in range(ports):
            await env.qp_install(READER_QPNS[port], ovr_en=True, ovr_prio=5)
        await env.block_output()

        # 48 cells below FLOOR + XOFF = 56, then 96 carved cells on top
        await on_each_port(env, lambda port, index: send(port, 1000, psn=index, pcp=LOSSLESS_PRIO), 3)
        reads = await on_each_port(env, lambda port, index: response(port, 1000, psn=index, pcp=LOSSLESS_PRIO), 6)
        await env.settle(400)
        env.expect_carved(reads, "over the XOFF threshold")
        for port in range(ports):
            queue = env.model.queues[8 * port + LOSSLESS_PRIO]
            if queue.occupancy <= 56 or queue.pfc_occupancy > 56 or queue.xoff:
                env.error(f"port {port}: the model has occupancy {queue.occupancy}, PFC view "
                          f"{queue.pfc_occupancy}, XOFF {queue.xoff}")
            if env.port_pfc[port]:
                env.error(f"port {port}: PFC frame after carved charges only: {env.pfc_events(port, LOSSLESS_PRIO)}")

        # an ordinary charge crosses
        await on_each_port(env, lambda port, index: send(port, 1000, psn=10, pcp=LOSSLESS_PRIO), 1)
        await env.settle(400)
        for port in range(ports):
            if [paused for _, paused in env.pfc_events(port, LOSSLESS_PRIO)] != [True]:
                env.error(f"port {port}: PFC frames {env.pfc_events(port, LOSSLESS_PRIO)} after the crossing")

        # the carved packets leave, the queue's own packets stay
        env.host.pause = False
        env.blocked = False
        await env.wait_host(4 * ports)
        await ClockCycles(dut.clk, 600)
        for port in range(ports):
            if any(not paused for _, paused in env.pfc_events(port, LOSSLESS_PRIO)):
                env.error(f"port {port}: XON after the release of carved packets only")
            if not env.model.queues[8 * port + LOSSLESS_PRIO].xoff:
                env.error(f"port {port}: the model left XOFF on carved releases")
        await env.check_pools("carved packets released")

        # the queue's own packets leave and bring XON
        await env.write(quantum, 2048)
        await env.release_output()
        await ClockCycles(dut.clk, 200)
        for port in range(ports):
            events = env.pfc_events(port, LOSSLESS_PRIO)
            if not events or events[-1][1]:
                env.error(f"port {port}: no XON after the queue drained: {events}")
        await env.finish_carve()

    await watchdog(body(), 1500000)


@cocotb.test()
async def override_charges_accounting_queue(dut):
    """READ responses of a QP with a priority override are scheduled from the override and charged to their
    accounting queue: a later frame of that queue has an exact ENQ_DEPTH that counts the carved cells."""
    env = CarveEnv(dut, seed=906)
    ports = env.num_ports

    async def body():
        await env.start()
        for port in range(ports):
            await env.qp_install(READER_QPNS[port], ovr_en=True, ovr_prio=5)
            await env.telem_enable(port, 1)
        await env.block_output()
        env.telem_exact_enq = True
        reads = await on_each_port(env, lambda port, index: response(port, 600 + 100 * index, psn=index), 4)
        after = await on_each_port(env, lambda port, index: send(port, 500, psn=index), 1)
        await env.settle()
        env.telem_exact_enq = False
        env.expect_carved(reads, "override")
        carved_cells = sum(charge(600 + 100 * index) for index in range(4))
        for record in after:
            if record.outcome.enq_depth != carved_cells:
                env.error(f"port {record.port}: the model's ENQ_DEPTH {record.outcome.enq_depth}, {carved_cells} "
                          "carved cells before it")
        for record in reads:
            if (record.outcome.meta.qprio, record.outcome.meta.aprio) != (5, 0):
                env.error("a READ response is not scheduled from its override")
        await env.check_pools("override")
        start = len(env.stamps)
        await env.release_output()
        stamps = env.stamps[start:]
        if sum(1 for stamp in stamps if stamp.enq == carved_cells and stamp.meta.qpn in OTHER_QPNS) != ports:
            env.error(f"ENQ_DEPTH of the frames behind the carved responses: {[stamp.enq for stamp in stamps]}")
        await env.finish_carve()

    await watchdog(body(), 1500000)


@cocotb.test()
async def unknown_qp_and_drop_mode(dut):
    """A READ response of an unknown QP is dropped as unknown, and one to a lossless queue in drop mode is
    dropped with DROPMODE, neither counted as a miss nor charged to the carve."""
    env = CarveEnv(dut, seed=907)
    ports = env.num_ports
    watchdog_us = 3

    async def body():
        await env.start(lossless=True, xoff=20, xon=5, headroom=2000)
        await env.block_output()
        unknown = await on_each_port(env, lambda port, index: frame_of(0x00CF00 + port, 800, opcode=READ_OP), 1)
        carved = await on_each_port(env, lambda port, index: response(port, 600, psn=index, pcp=LOSSLESS_PRIO), 2)
        await on_each_port(env, lambda port, index: send(port, 1500, psn=index, pcp=LOSSLESS_PRIO), 3)
        await env.settle()
        env.expect_carved(carved, "before the storm")
        for record in unknown:
            if record.outcome.reason != "unknown_qp":
                env.error(f"port {record.port}: the model gives {record.outcome.reason} for an unknown QP")

        await env.write(regs.WATCHDOG_TIME, watchdog_us)
        storms = 0
        for _ in range(4 * watchdog_us):
            await ClockCycles(dut.clk, 333)
            storms = await env.read64(regs.global_stat("STORM"))
            if storms >= ports:
                break
        if storms != ports:
            env.error(f"STORM {storms}, {ports} expected")
        for port in range(ports):
            env.model.storm(port, LOSSLESS_PRIO)
        await env.write(regs.WATCHDOG_TIME, 0)
        dropped = await on_each_port(env, lambda port, index: response(port, 400, psn=10 + index,
                                                                       pcp=LOSSLESS_PRIO), 2)
        await env.settle()
        for record in dropped:
            if record.outcome.reason != "DROPMODE":
                env.error(f"port {record.port}: the model gives {record.outcome.reason} in drop mode")
        await env.check_pools("drop mode")
        await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 1500000)


@cocotb.test()
async def telemetry_on_carved_packets(dut):
    """Carved and ordinary packets of the same queues behind a stalled host and drained with arrivals
    stopped: every packet is stamped, and both depths are exact and count the carved cells."""
    env = CarveEnv(dut, seed=908)
    ports = env.num_ports
    rng = random.Random(908)

    async def body():
        await env.start(carves=(1000,) * ports)
        for port in range(ports):
            await env.telem_enable(port, 1)
        start = len(env.stamps)
        for round_index in range(2):
            await env.block_output()
            env.telem_exact_enq = True

            def mixed(port, index):
                length = rng.randint(60, 1500)
                pcp = rng.choice((None, 3))
                if rng.random() < 0.5:
                    return response(port, length, psn=index, pcp=pcp, opcode=rng.choice((0x0D, 0x0E, 0x0F, 0x10)))
                return send(port, length, psn=index, pcp=pcp)

            records = await on_each_port(env, mixed, 16)
            await env.settle()
            env.telem_exact_enq = False
            if not any(record.outcome.carved for record in records):
                env.error("no packet was carved")
            env.mark_drain()
            await env.release_output(busy=0.4 * round_index)
        stamps = [stamp for stamp in env.stamps[start:] if stamp.meta.qpn != FILLER_QPN]
        carved = [stamp for stamp in stamps if stamp.outcome.carved]
        if len(stamps) != 2 * 16 * ports or any(stamp.enq_exact is None or stamp.deq_exact is None
                                                 for stamp in stamps):
            env.error(f"{len(stamps)} stamped packets with exact depths, {2 * 16 * ports} expected")
        if not carved or not any(stamp.enq for stamp in carved) or not any(stamp.deq for stamp in carved):
            env.error("no carved packet with depths above zero")
        await env.finish_carve()

    await watchdog(body(), 1500000)


@cocotb.test()
async def reset_with_carved_packets(dut):
    """Reset with carved packets buffered and arriving: CARVE, CARVE_USED and SHARED_USED read 0 in the first
    access after reset, the carve stays off until CARVE is written, and nothing carved survives."""
    env = CarveEnv(dut, seed=909)
    ports = env.num_ports
    rng = random.Random(909)
    last = ports - 1
    probes = (regs.port_reg(last, regs.P_CARVE_USED), regs.SHARED_USED, regs.port_reg(last, regs.P_CARVE))

    async def body():
        for probe in probes:
            await env.start(shared_pool=4000)
            env.host.set_pause_generator(random_pause(rng, 0.8))
            for index in range(30):
                for port in range(ports):
                    if index % 3:
                        env.queue_frame(response(port, rng.randint(60, 2000), psn=index), port)
                    else:
                        env.queue_frame(send(port, rng.randint(60, 2000), psn=index), port)
            while sum(len(queue.frames) for queue in env.queues) > 10 * ports:
                await ClockCycles(dut.clk, 16)
            if not all(env.model.carve_port_used):
                env.error(f"no carved packet buffered on some port before the reset: {env.model.carve_port_used}")
            read = await reset_now(env, lambda: env.read_resp(probe))
            env.host.clear_pause_generator()
            env.host.pause = False
            value, resp = await read
            if value != 0 or resp != RESP_OKAY:
                env.error(f"0x{probe:04x} in the first access after reset: 0x{value:08x} response {resp}")

            await env.wait_init()
            for port in range(ports):
                for offset in (regs.P_CARVE, regs.P_CARVE_USED):
                    value = await env.read(regs.port_reg(port, offset))
                    if value:
                        env.error(f"port {port} register 0x{offset:03x} reads {value} after reset")
                for name in ("CARVE_ADMIT", "CARVE_MISS"):
                    value = await env.read64(regs.port_stat(port, name))
                    if value:
                        env.error(f"port {port} {name} is {value} after reset")
            if await env.read(regs.SHARED_USED):
                env.error("SHARED_USED is not 0 after reset")

        # CARVE is 0 after reset: a READ response takes the ordinary checks and counts no miss
        await env.start(carves=(0,) * ports)
        records = await on_each_port(env, lambda port, index: response(port, 500, psn=index), 2)
        await env.settle()
        env.expect_carved(records, "after reset", carved=False)
        await env.finish_carve()

    await watchdog(body(), 1500000)


def sized(cells):
    """Frame length without FCS of an untagged RoCEv2 frame charged cells cells."""
    return max(64 * cells - 4, 60)


async def fill_shared(env, psn):
    """Lossy jumbo frames on priority 0 of each port until the shared pool refuses them, then one frame on
    priority 1, a queue that the dynamic threshold still lets in, that takes exactly what is left. An ALPHA
    of 7 keeps the threshold from refusing priority 0 before fewer cells than a jumbo frame are left."""
    pool = env.model.cfg(regs.SHARED_POOL)
    count = ceil_div(max(pool - env.model.shared_total, 0), charge(JUMBO) * env.num_ports) + 1
    await on_each_port(env, lambda port, index: send(port, JUMBO, psn=psn + index), count)
    left = pool - env.model.shared_total
    if left > 0:
        env.queue_frame(send(0, sized(left), psn=psn + count, pcp=1), 0)
        await env.settle()
    if env.model.shared_total != pool:
        env.error(f"the shared pool holds {env.model.shared_total} of {pool} cells")


def carve_fill(port, room, psn):
    """READ responses of at most a jumbo frame each that take room cells of the port's carve."""
    frames = []
    while room > 0:
        cells = min(room, charge(JUMBO))
        frames.append(response(port, sized(cells), psn=psn + len(frames)))
        room -= cells
    return frames


def cap_drops(env, label, lossless_pool=True):
    for qid in range(8 * env.num_ports):
        stats = env.model.drop_stats[qid]
        if stats["CAP"] or (lossless_pool and qid % 8 == LOSSLESS_PRIO and stats["POOL"]):
            env.error(f"{label}: the model drops on queue {qid}: {stats}")
    if env.model.int_status >> regs.INT_LOSSLESS_DROP & 1:
        env.error(f"{label}: the model raises LOSSLESS_DROP")


@cocotb.test()
async def held_count_sizing(dut):
    """Pools sized to exactly 16,384 - 256 - H (review C1) with the shared pool full, the carve filled to the
    cell beside dropped frames of other queues or ports and an ICRC failure: no carved response and no lossless
    frame is dropped, and no frame meets the cap."""
    env = CarveEnv(dut, seed=910)
    ports = env.num_ports
    budget = CAP - held_bound(ports)
    carves = (1000, 900, 1100, 950)[:ports]
    headroom = 300
    shared = budget - sum(carves) - headroom * ports - FILLER_FLOOR

    async def body():
        env.log.info("H %d cells, budget %d, shared pool %d, carves %s, headroom %d a port", held_bound(ports),
                     budget, shared, carves, headroom)
        await env.start(carves=carves, shared_pool=shared, alpha=7, floor=0, lossless=True, headroom=headroom)
        await env.block_output()
        await fill_shared(env, 0)

        # all of each carve but its last jumbo response
        for port in range(ports):
            for frame in carve_fill(port, carves[port] - charge(JUMBO), 100):
                env.queue_frame(frame, port)
            await env.settle()

        # the last response beside a failing one, dropped lossy frames and lossless frames in headroom
        finals = []
        for port in range(ports):
            env.queue_frame(response(port, JUMBO, psn=200, bad_icrc=True), port)
            for index in range(3):
                env.queue_frame(send(port, JUMBO, psn=201 + index), port)
                env.queue_frame(send(port, 1000, psn=204 + index, pcp=LOSSLESS_PRIO), port)
            finals.append(env.queue_frame(response(port, JUMBO, psn=207), port))
        await env.settle()
        env.expect_carved(finals, "carve filled to the cell")
        await env.check_pools("carve full")
        for port in range(ports):
            if env.model.carve_port_used[port] != carves[port]:
                env.error(f"port {port}: the carve holds {env.model.carve_port_used[port]} of {carves[port]} cells")
        cap_drops(env, "held count")
        await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 3000000)


@cocotb.test()
async def pool_move(dut):
    """Cells moved from the carve to the shared pool and back with the buffer full (review C2), each in two
    commits in the order given, with no lossless or carved drop; then one commit that shrinks the carve and
    grows the shared pool at once, after which the cap drops frames, lossless and READ responses included."""
    env = CarveEnv(dut, seed=911)
    ports = env.num_ports
    budget = CAP - held_bound(ports)
    carves = (1000, 900, 1100, 950)[:ports]
    moved = 400
    headroom = 300
    shared = budget - sum(carves) - headroom * ports - FILLER_FLOOR
    # cells the cap leaves when the last frame before it is decided, past the held cells of one frame; the
    # block has released up to HOST_AHEAD more of the filler, so the frames past the cap are larger than both
    slack = 24
    past = 64 * (slack + HOST_AHEAD + 8) - 4

    async def lossless_and_reads(psn, rooms):
        records = []
        for port in range(ports):
            records += [env.queue_frame(frame, port) for frame in carve_fill(port, rooms[port], psn)]
            for index in range(2):
                env.queue_frame(send(port, 1000, psn=psn + 50 + index, pcp=LOSSLESS_PRIO), port)
            await env.settle()
        return records

    async def wait_register(addr, limit):
        for _ in range(2000):
            if await env.read(addr) <= limit:
                return
            await ClockCycles(dut.clk, 64)
        env.error(f"0x{addr:04x} never fell to {limit}")

    async def body():
        await env.start(carves=carves, shared_pool=shared, alpha=7, floor=0, lossless=True, headroom=headroom)
        await env.block_output()
        await fill_shared(env, 0)
        reads = await lossless_and_reads(100, [carve - moved - 40 for carve in carves])
        env.expect_carved(reads, "before the move")

        # carve to shared: shrink, commit, wait, grow, commit
        for port in range(ports):
            await env.write(regs.port_reg(port, regs.P_CARVE), carves[port] - moved)
        await env.write(regs.COMMIT, 1)
        for port in range(ports):
            await wait_register(regs.port_reg(port, regs.P_CARVE_USED), carves[port] - moved)
        await env.write(regs.SHARED_POOL, shared + moved * ports)
        await env.write(regs.COMMIT, 1)
        await fill_shared(env, 200)
        reads = await lossless_and_reads(300, [40] * ports)
        env.expect_carved(reads, "after the move to the shared pool")
        cap_drops(env, "carve moved to the shared pool")
        await env.check_pools("carve moved to the shared pool")

        # and back, the shared pool drained by the host meanwhile
        await env.write(regs.SHARED_POOL, shared)
        await env.write(regs.COMMIT, 1)
        await env.release_output()
        await wait_register(regs.SHARED_USED, shared)
        for port in range(ports):
            await env.write(regs.port_reg(port, regs.P_CARVE), carves[port])
        await env.write(regs.COMMIT, 1)
        await env.block_output()
        await fill_shared(env, 400)
        reads = await lossless_and_reads(500, [carve - 40 for carve in carves])
        env.expect_carved(reads, "after the move back")
        cap_drops(env, "moved back")
        await env.check_pools("moved back")

        # one commit in the wrong order: the carve keeps its cells and the grown shared pool reaches the cap
        for port in range(ports):
            await env.write(regs.port_reg(port, regs.P_CARVE), 0)
        await env.write(regs.SHARED_POOL, shared + sum(carves))
        await env.write(regs.COMMIT, 1)
        psn = 600
        while True:
            room = CAP - env.model.charged_total - slack
            cells = charge(JUMBO) if room >= charge(JUMBO) else room
            if cells < 2:
                break
            record = env.queue_frame(send(0, sized(cells), psn=psn), 0)
            psn += 1
            await env.settle(60)
            if not record.outcome.admitted:
                env.error(f"a frame of {cells} cells is dropped below the cap: {record.outcome.reason}")
                break
        late = [env.queue_frame(send(0, JUMBO, psn=psn), 0),
                env.queue_frame(send(0, past, psn=psn + 1, pcp=LOSSLESS_PRIO), 0),
                env.queue_frame(response(0, past, psn=psn + 2), 0)]
        await env.settle()
        for record in late:
            if record.outcome.reason != "CAP":
                env.error(f"the model gives {record.outcome.reason} past the cap with {env.model.charged_total} "
                          "cells charged")
        await env.check_pools("overcommitted")
        await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 4000000)


@cocotb.test()
async def qp_limit_with_carved_responses(dut):
    """A QP with a small LIMIT (review C3) receives carved READ responses, SENDs and ACKs, on a lossy and a
    lossless priority: the responses cause no QPLIMIT drop and no forced mark, their metadata gives 0 charged
    cells, and the host returns credit for the other frames only."""
    env = CarveEnv(dut, seed=912)
    ports = env.num_ports
    limit = 20
    kinds = ((1000, packets.OP_RC_SEND_ONLY), (60, packets.OP_RC_ACK), (1000, packets.OP_RC_SEND_ONLY))

    async def body():
        await env.start(carves=(600,) * ports, lossless=True)
        env.keep_delivered = True
        for port in range(ports):
            await env.qp_install(READER_QPNS[port], limit=limit)
        await env.block_output()
        for pcp in (None, LOSSLESS_PRIO):
            reads = await on_each_port(env, lambda port, index: response(port, 1000, psn=index, pcp=pcp, ecn=1), 5)
            env.expect_carved(reads, f"over the QP limit on PCP {pcp}")
            others = await on_each_port(env, lambda port, index: frame_of(
                READER_QPNS[port], kinds[index][0], psn=10 + index, pcp=pcp, ecn=1, opcode=kinds[index][1]), 3)
            for record in reads:
                if record.outcome.meta.mark:
                    env.error(f"port {record.port}: the model marks a carved response")
            # the last SEND finds 17 cells on the QP
            for record in others[2::3]:
                wanted = "ok" if pcp is not None else "QPLIMIT"
                if record.outcome.reason != wanted:
                    env.error(f"port {record.port}: the model gives {record.outcome.reason} for the SEND over the "
                              "limit")
        await env.check_pools("QP limit")
        for port in range(ports):
            marks = env.model.port_stats[port]["QP_LIMIT_MARK"]
            if marks != 3:
                env.error(f"port {port}: {marks} forced marks in the model, the three lossless frames expected")
        returned = env.credits_returned
        await env.release_output()
        await env.drain()
        returns = env.credits_returned - returned
        credited = sum(1 for meta, _ in env.delivered if meta.roce and meta.cells)
        responses = [meta for meta, _ in env.delivered if meta.opcode == READ_OP]
        if len(responses) != 10 * ports or any(meta.cells or meta.mark for meta in responses):
            env.error(f"{len(responses)} READ responses delivered, 0 charged cells and no mark expected on each")
        if returns != credited:
            env.error(f"{returns} credit returns for {credited} packets with charged cells")
        await env.finish_carve()

    await watchdog(body(), 1500000)


@cocotb.test()
async def back_to_back(dut):
    """Carved and ordinary short frames back to back (review C4), of one queue and of one port, lossy and
    lossless, in every order, with room in the carve for one response, so that the second of two responses
    sees the first one's charge."""
    env = CarveEnv(dut, seed=913)
    ports = env.num_ports
    orders = [(first, second) for first in "RS" for second in "RS"]
    layouts = [(0, 0), (LOSSLESS_PRIO, LOSSLESS_PRIO), (0, LOSSLESS_PRIO), (LOSSLESS_PRIO, 0)]

    def short_frame(port, kind, prio, psn):
        pcp = None if prio == 0 else prio
        if kind == "R":
            return response(port, 60, psn=psn, pcp=pcp)
        return send(port, 60, psn=psn, pcp=pcp)

    async def body():
        await env.start(carves=(100,) * ports, lossless=True, headroom=200)
        env.driver.wire_rate = None
        await env.block_output()
        psn = 0
        for prios in layouts:
            for order in orders:
                # room for the larger of the pair's responses, a tagged one taking two cells
                room = max([charge_of(short_frame(0, kind, prio, 0)) for kind, prio in zip(order, prios) if kind == "R"],
                           default=1)
                for port in range(ports):
                    await env.write(regs.port_reg(port, regs.P_CARVE), env.model.carve_port_used[port] + room)
                await env.write(regs.COMMIT, 1)
                pairs = []
                for port in range(ports):
                    pairs.append([env.queue_frame(short_frame(port, kind, prio, psn + index), port)
                                  for index, (kind, prio) in enumerate(zip(order, prios))])
                psn += 2
                await env.settle()
                for pair in pairs:
                    carved = [record.outcome.carved for record in pair]
                    wanted = [kind == "R" and "R" not in "".join(order[:index]) for index, kind in enumerate(order)]
                    if carved != wanted:
                        env.error(f"{order} on priorities {prios}: the model carves {carved}")
                await env.check_pools(f"{order} on priorities {prios}")
        await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 2000000)


@cocotb.test()
async def carved_back_to_back(dut):
    """One-cell READ responses, all fitting the carve, at a MAC beat every cycle, of one queue and then
    alternating between two priorities of the port by DSCP, so that on KP1 carved responses are decided in
    back-to-back cycles of the same queue and of the same port. The run is short enough that the header queue
    never overruns."""
    env = CarveEnv(dut, seed=915)
    ports = env.num_ports
    # priority by dscp, dscp 0 kept for the filler
    prios = (1, 1, 1, 1, 4, 1, 4, 1, 4, 1)
    burst = len(prios)

    def middle(port, index):
        # 58 header bytes and 2 of payload, 64 with the fcs
        return response(port, 60, psn=index, opcode=packets.OP_RC_READ_MIDDLE, dscp=8 * prios[index % burst])

    async def body():
        await env.start(carves=(100,) * ports,
                        port_regs={regs.P_CFG: 1 | NON_ROCE_PRIO << 1, regs.P_DSCP_MAP: FILLER_PCP})
        env.driver.wire_rate = None
        await env.block_output()
        for round_index in range(2):
            records = await on_each_port(env, lambda port, index: middle(port, burst * round_index + index), burst)
            await env.settle()
            env.expect_carved(records, "back to back")
            for port in range(ports):
                mine = [record for record in records if record.port == port]
                seen = [(len(record.wire), record.outcome.meta.aprio) for record in mine]
                if seen != [(64, prio) for prio in prios]:
                    env.error(f"port {port}: responses of (bytes, priority) {seen}")
                starts = [record.start_cycle for record in mine]
                if ports == 1 and any(b - a != 1 for a, b in zip(starts, starts[1:])):
                    env.error(f"port {port}: the responses did not start in consecutive cycles: {starts}")
            await env.check_pools(f"round {round_index}")
            await env.release_output()
            await env.check_pools(f"round {round_index} drained")
            for port in range(ports):
                if env.model.carve_port_used[port]:
                    env.error(f"port {port}: the model keeps {env.model.carve_port_used[port]} carved cells")
            await env.block_output()
        for port in range(ports):
            for name in ("CARVE_ADMIT", "DROP_OVERRUN"):
                value = await env.read64(regs.port_stat(port, name))
                if value != env.model.port_stats[port][name]:
                    env.error(f"port {port}: {name} {value}, model {env.model.port_stats[port][name]}")
            if env.model.port_stats[port]["CARVE_ADMIT"] != 2 * burst:
                env.error(f"port {port}: the model admits {env.model.port_stats[port]['CARVE_ADMIT']} to the carve")
        overrun = await env.read64(regs.global_stat("DROP_OVERRUN"))
        if overrun != env.model.global_stats["DROP_OVERRUN"]:
            env.error(f"DROP_OVERRUN {overrun}, model {env.model.global_stats['DROP_OVERRUN']}")
        await env.release_output()
        await env.finish_carve()

    await watchdog(body(), 1000000)


@cocotb.test()
async def carved_failures(dut):
    """Carved frames that fail after admission (review C5): an ICRC failure and an abort by a port disabled in
    mid-frame give the whole charge back to the carve, and short responses on every port at a beat a cycle,
    below the burst tolerance, leave nothing in it. An overflow is not sent: a frame that overflows at its
    first cell is dropped before admission, and the abort after admission is reached only by the unit tests
    of the ingress."""
    env = CarveEnv(dut, seed=914)
    ports = env.num_ports
    mask = (1 << ports) - 1

    async def body():
        await env.start()
        await env.block_output()
        await on_each_port(env, lambda port, index: response(port, 800, psn=index), 2)
        for port in range(ports):
            bad = env.queue_frame(response(port, JUMBO, psn=10, bad_icrc=True), port)
            cut = env.queue_frame(response(port, JUMBO, psn=11), port, aborted=True)
            while len(cut.beat_cycles) < 60:
                await RisingEdge(dut.clk)
            env.expect_carved([bad, cut], "failed after admission")
            await env.enable_ports(mask & ~(1 << port))
            written = env.cycle
            while cut.end_cycle is None:
                await RisingEdge(dut.clk)
            if written >= cut.end_cycle:
                env.error(f"port {port}: the disable did not land inside the frame")
            await ClockCycles(dut.clk, 40)
            await env.enable_ports(mask)
            await env.settle()
            await env.check_pools(f"port {port} after its failed frames")

        # every port at a beat a cycle with short READ responses, the host free
        env.driver.wire_rate = None
        await env.release_output()
        for index in range(120):
            for port in range(ports):
                env.queue_frame(response(port, 65, psn=100 + index), port)
        await env.finish_carve()

    await watchdog(body(), 2000000)
