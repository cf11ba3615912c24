import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import burst_pause, packets, random_pause, regs, watchdog
from kpmac import DrivenEnv, wire_record

# 100 Gb/s is 37.5 bytes on the wire in one 3 ns cycle
WIRE_BYTES_PER_CYCLE = 37.5
QUANTUM_NS = 5.12
CLK_NS = 3

MAX_FRAME = 9216
MAX_FRAME_CELLS = -(-MAX_FRAME // 64)

# partner timing in cycles: its response delay and the cable one way
RESPONSE = 300
CABLE = 100
PAUSE_APPLY = RESPONSE + 2 * CABLE

LOSSLESS = (3, 4)
FLOOR = 64
XOFF = 400
XON = 200
SHARED_POOL = 8000
PAUSE_QUANTA = 0x2000
REFRESH = 8000

PFC_DST = "01:80:c2:00:00:01"
PORT_MAC = 0x02AABBCCDD01

QP_PLAIN = 0x000301
QP_OVERRIDE = 0x000302
QP_FOUR = 0x000401
OVERRIDE_PRIO = 5
QPNS = (QP_PLAIN, QP_OVERRIDE, QP_FOUR)

# limit from the last beat of the crossing frame to the request; the admission is at the second cell,
# which the last beat never precedes
XOFF_LIMIT = 20
# The block releases a cell when it reads it for the host, the model when the host has taken the whole
# packet, so the block's occupancy can be lower by what its host output has read ahead. That is taken as
# at most one packet of the largest size, and decisions within that many cells of a threshold are not judged.
HOST_STAGE_CELLS = MAX_FRAME_CELLS


def headroom_allowance():
    wire_bytes = int(PAUSE_APPLY * WIRE_BYTES_PER_CYCLE) + 84
    return 2 * MAX_FRAME_CELLS + 2 * -(-wire_bytes // 85)


HEADROOM = len(LOSSLESS) * headroom_allowance()


def pause_cycles(quanta):
    return int(quanta * QUANTUM_NS / CLK_NS)


class Partner:
    """Link partner that pauses its priorities as the PFC frames tell it."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.timers = [0] * 8
        self.started = [False] * 8
        self.pending_frames = deque()
        self.queues = {prio: deque() for prio in range(8)}
        self.hold_until = {}
        self.lapses = 0
        self.paused_cycles = [0] * 8

    def pending(self):
        return any(self.queues.values())

    def add(self, prio, frame, label=None, not_before=None):
        self.queues[prio].append((frame, label, not_before))

    def receive_pfc(self, cycle, enables, times):
        self.pending_frames.append((cycle + PAUSE_APPLY, enables, times))

    def tick(self, cycle):
        """One cycle of the pause timers, then the PFC frames that take effect now."""
        for prio in range(8):
            if self.timers[prio]:
                self.timers[prio] -= 1
                self.paused_cycles[prio] += 1
                if not self.timers[prio]:
                    self._lapse(prio, cycle, "expiry")
        while self.pending_frames and self.pending_frames[0][0] <= cycle:
            _, enables, times = self.pending_frames.popleft()
            for prio in range(8):
                if not (enables >> prio) & 1:
                    continue
                if times[prio]:
                    self.timers[prio] = pause_cycles(times[prio])
                    self.started[prio] = True
                elif self.timers[prio]:
                    self.timers[prio] = 0
                    self._lapse(prio, cycle, "XON")

    def _lapse(self, prio, cycle, cause):
        self.lapses += 1
        queue = self.env.model.queues[prio]
        if not queue.xoff:
            return
        floor = self.env.model.queue_cfg(0, prio, regs.Q_FLOOR)
        xon = self.env.model.queue_cfg(0, prio, regs.Q_XON)
        if queue.hdrm_used == 0 and queue.occupancy < floor + xon + HOST_STAGE_CELLS:
            return
        self.env.error(f"partner pause of priority {prio} lapsed by {cause} at cycle {cycle} while the model "
                       f"holds it in XOFF (occupancy {queue.occupancy}, headroom {queue.hdrm_used})")

    def source(self, port, cycle):
        ready = []
        for prio, queue in self.queues.items():
            if not queue or self.timers[prio]:
                continue
            not_before = queue[0][2]
            if not_before is not None and cycle < not_before:
                continue
            ready.append(prio)
        if not ready:
            return None
        prio = self.rng.choice(ready)
        frame, label, _ = self.queues[prio].popleft()
        return wire_record(packets.with_fcs(frame), 0, label=label)


class PfcEnv(DrivenEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed, num_ports=1, mac_w=512, wire_bytes_per_cycle=WIRE_BYTES_PER_CYCLE)
        self.partner = Partner(self, random.Random(seed + 1))
        self.driver.set_source(0, self.partner.source)
        self.driver.beat_listeners.append(self._beat)
        self.model.pfc_listener = self._model_pfc
        self.grant_delay = lambda: self.rng.randint(0, 40)
        self.pfc_log = []
        self.req_rises = []
        self.xoff_latencies = []
        self.open_crossings = []
        self.model_state = {}
        self.current_record = None
        self.sent_quanta = PAUSE_QUANTA

    # model events, stamped with the beat that completes the headers
    def _model_receive(self, record):
        self.current_record = record
        super()._model_receive(record)

    def _beat(self, port, record, beat):
        if beat == 0:
            self.current_record = record

    def _model_pfc(self, port, prio, state):
        record = self.current_record
        queue = self.model.queues[prio]
        self.log.info("model: priority %d %s at cycle %d, occupancy %d, headroom %d", prio,
                      "enters XOFF" if state else "leaves XOFF", self.cycle, queue.occupancy, queue.hdrm_used)
        self.model_state[prio] = (state, self.cycle)
        if state and record is not None and record.end_cycle is None:
            beats = self.driver.beats(record)
            record.crossing_prio = prio
            self.open_crossings.append((record, beats - 1, prio))

    async def _pfc_mac(self):
        """MAC side of the PFC port: grants after a delay and hands the frame to the partner."""
        dut = self.dut
        previous_req = 0
        while True:
            await RisingEdge(dut.clk)
            self.partner.tick(self.cycle)
            req = int(dut.pfc_req.value) & 1
            if req and not previous_req:
                self.req_rises.append(self.cycle)
                self._close_crossings(self.cycle)
            previous_req = req
            if not req or self.in_reset:
                continue
            delay = self.grant_delay()
            for _ in range(delay):
                await RisingEdge(dut.clk)
                self.partner.tick(self.cycle)
            dut.pfc_gnt.value = 1
            await RisingEdge(dut.clk)
            self.partner.tick(self.cycle)
            grant_cycle = self.cycle
            snapshot = self._snapshot()
            dut.pfc_gnt.value = 0
            while True:
                await RisingEdge(dut.clk)
                self.partner.tick(self.cycle)
                if int(dut.pfc_tvalid.value) & 1 and int(dut.pfc_tready.value) & 1:
                    data = int(dut.pfc_tdata.value).to_bytes(64, "little")
                    keep = int(dut.pfc_tkeep.value)
                    if not int(dut.pfc_tlast.value) & 1:
                        self.error(f"PFC frame at cycle {self.cycle} longer than one beat")
                    if keep != (1 << 60) - 1:
                        self.error(f"PFC beat keep 0x{keep:x}, 60 bytes expected")
                    self._pfc_frame(data[:60], grant_cycle, snapshot)
                    break
            previous_req = int(dut.pfc_req.value) & 1
            if previous_req:
                self.req_rises.append(self.cycle)
                self._close_crossings(self.cycle)

    async def _pfc_monitor(self):
        return

    def _close_crossings(self, cycle):
        still_open = []
        for record, beat, prio in self.open_crossings:
            if len(record.beat_cycles) <= beat:
                still_open.append((record, beat, prio))
                continue
            latency = cycle - record.beat_cycles[beat]
            self.xoff_latencies.append(latency)
            if latency > XOFF_LIMIT:
                self.error(f"XOFF of priority {prio}: pfc_req {latency} cycles after the last beat")
        self.open_crossings = still_open

    def _snapshot(self):
        state = {}
        for prio in range(8):
            queue = self.model.queues[prio]
            floor = self.model.queue_cfg(0, prio, regs.Q_FLOOR)
            xon = self.model.queue_cfg(0, prio, regs.Q_XON)
            xoff = self.model.queue_cfg(0, prio, regs.Q_XOFF)
            near = queue.hdrm_used == 0 and (queue.occupancy < floor + xon + HOST_STAGE_CELLS or
                                             abs(queue.occupancy - floor - xoff) <= HOST_STAGE_CELLS)
            changed = self.model_state.get(prio, (False, -10**9))[1]
            state[prio] = (queue.xoff, near, self.cycle - changed)
        return state

    def _pfc_frame(self, data, grant_cycle, snapshot):
        pfc = packets.parse_pfc(data)
        self.pfc_log.append((self.cycle, grant_cycle, pfc))
        self.log.info("PFC frame granted at cycle %d: enables 0x%02x, times %s", grant_cycle, pfc["enables"],
                      pfc["times"])
        if pfc["dst"] != PFC_DST:
            self.error(f"PFC destination {pfc['dst']}")
        expected_src = ":".join(f"{(PORT_MAC >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))
        if pfc["src"] != expected_src:
            self.error(f"PFC source {pfc['src']}, expected {expected_src}")
        if pfc["type"] != 0x8808 or pfc["opcode"] != 0x0101:
            self.error(f"PFC EtherType 0x{pfc['type']:04x} opcode 0x{pfc['opcode']:04x}")
        if pfc["enables"] >> 8:
            self.error(f"PFC enable vector 0x{pfc['enables']:04x} has bits above priority 7")
        if any(pfc["tail"]):
            self.error("PFC frame has nonzero bytes after the pause times")
        for prio in range(8):
            enabled = (pfc["enables"] >> prio) & 1
            time = pfc["times"][prio]
            xoff, near_xon, since = snapshot[prio]
            where = f"PFC frame granted at cycle {grant_cycle}, priority {prio}"
            if prio not in LOSSLESS:
                if enabled or time:
                    self.error(f"{where}: enable {enabled} time {time} on a lossy priority")
                continue
            if time not in (0, self.sent_quanta) or (time and not enabled):
                self.error(f"{where}: enable {enabled} time {time}")
            recent = since <= XOFF_LIMIT + 16
            if xoff and not near_xon and not recent and time != self.sent_quanta:
                self.error(f"{where}: the model holds XOFF since {since} cycles, frame time {time}")
            if time and not xoff and not recent and not near_xon:
                self.error(f"{where}: XOFF in the frame, the model left XOFF {since} cycles before")
            if enabled and not time and xoff and not near_xon and not recent:
                self.error(f"{where}: XON in the frame while the model holds XOFF")
        self.partner.receive_pfc(self.cycle, pfc["enables"], pfc["times"])


def roce_frame(rng, qpn, prio, psn, length=None):
    if length is None:
        length = rng.choice([rng.randint(64, 300), rng.randint(300, 2000), rng.randint(2000, MAX_FRAME - 4)])
    return packets.roce_sized(qpn, length, psn=psn, tags=[(0x8100, prio, 10 + prio)])


async def bring_up(env):
    await env.reset()
    await env.wait_init()
    await env.write(regs.SHARED_POOL, SHARED_POOL)
    for prio in range(8):
        await env.write(regs.queue_reg(0, prio, regs.Q_ALPHA), 7)
        await env.write(regs.queue_reg(0, prio, regs.Q_FLOOR), FLOOR)
        if prio in LOSSLESS:
            await env.write(regs.queue_reg(0, prio, regs.Q_XOFF), XOFF)
            await env.write(regs.queue_reg(0, prio, regs.Q_XON), XON)
    lossless = sum(1 << prio for prio in LOSSLESS)
    await env.write(regs.port_reg(0, regs.P_CFG), lossless << 8)
    await env.write(regs.port_reg(0, regs.P_MAX_FRAME), MAX_FRAME)
    await env.write(regs.port_reg(0, regs.P_MAC_LO), PORT_MAC & 0xFFFFFFFF)
    await env.write(regs.port_reg(0, regs.P_MAC_HI), PORT_MAC >> 32)
    await env.write(regs.port_reg(0, regs.P_HEADROOM), HEADROOM)
    await env.write(regs.port_reg(0, regs.P_PAUSE_QUANTA), PAUSE_QUANTA)
    await env.write(regs.port_reg(0, regs.P_REFRESH), REFRESH)
    await env.write(regs.COMMIT, 1)
    await env.qp_install(QP_PLAIN)
    await env.qp_install(QP_OVERRIDE, ovr_en=True, ovr_prio=OVERRIDE_PRIO)
    await env.qp_install(QP_FOUR)
    env.start_driver()
    await env.enable_ports(1)


async def wait_partner(env, limit=0):
    while sum(len(queue) for queue in env.partner.queues.values()) > limit:
        await ClockCycles(env.dut.clk, 64)


async def wait_model_xoff(env, prio, state, max_cycles):
    for _ in range(max_cycles // 16):
        if env.model.queues[prio].xoff == state:
            return True
        await ClockCycles(env.dut.clk, 16)
    return False


@cocotb.test()
async def lossless_partner_zero_loss(dut):
    """A pausing partner at line rate on priorities 3 and 4, random and long host stalls: nothing lost."""
    env = PfcEnv(dut, seed=501)
    rng = random.Random(501)
    partner = env.partner
    psn = {QP_PLAIN: 0, QP_OVERRIDE: 0, QP_FOUR: 0}

    def queue_frames(count, qps):
        for _ in range(count):
            qpn, prio = rng.choice(qps)
            partner.add(prio, roce_frame(rng, qpn, prio, psn[qpn]))
            psn[qpn] += 1

    async def body():
        await bring_up(env)
        env.log.info("headroom %d cells for %d lossless priorities", HEADROOM, len(LOSSLESS))

        # random host stalls, both lossless priorities and the override
        env.host.set_pause_generator(random_pause(rng, 0.6))
        queue_frames(40, [(QP_PLAIN, 3), (QP_OVERRIDE, 3), (QP_FOUR, 4)])
        for index in range(20):
            partner.add(0, packets.udp_sized(rng.randint(64, 1500), seed=index))
        await wait_partner(env)

        # long stalls that outlast a refresh period
        env.host.set_pause_generator(burst_pause(rng, 200, 12000))
        queue_frames(40, [(QP_PLAIN, 3), (QP_OVERRIDE, 3), (QP_FOUR, 4)])
        await wait_partner(env)

        # a grant held back for many cycles while the other priority crosses
        env.host.pause = True
        env.host.clear_pause_generator()
        env.host.pause = True
        await drain_to_xon(env)
        env.grant_delay = lambda: 200
        queue_frames(40, [(QP_PLAIN, 3)])
        await wait_model_xoff(env, 3, True, 20000)
        queue_frames(40, [(QP_FOUR, 4)])
        await wait_partner(env)
        await ClockCycles(dut.clk, 2000)
        env.grant_delay = lambda: env.rng.randint(0, 40)
        check_delayed_grant(env)

        await env.drain_driven(quiet_cycles=20000)
        await check_end(env)

    await watchdog(body(), 300000)


async def drain_to_xon(env):
    """Lets the host read until every lossless priority is out of XOFF, then stalls it again."""
    env.host.pause = False
    for prio in LOSSLESS:
        await wait_model_xoff(env, prio, False, 400000)
    await ClockCycles(env.dut.clk, 2000)
    env.host.pause = True


def check_delayed_grant(env):
    """Among frames granted 200 cycles after their request, one must carry an XOFF that arose in the wait."""
    found = False
    for cycle, grant, pfc in env.pfc_log:
        rise = max((r for r in env.req_rises if r <= grant), default=None)
        if rise is None or grant - rise < 200:
            continue
        changed = env.model_state.get(4, (False, 0))
        if rise < changed[1] < grant - XOFF_LIMIT and changed[0] and (pfc["enables"] >> 4) & 1 and pfc["times"][4]:
            found = True
    if not found:
        env.error("no PFC frame granted after a long wait carried the XOFF of priority 4 that arose in the wait")


async def check_end(env, paused=LOSSLESS):
    for prio in range(8):
        for reason in ("POOL", "CAP"):
            seen = await env.read64(regs.drop_stat(prio, reason))
            if prio in LOSSLESS and seen:
                env.error(f"{seen} lossless drops of priority {prio} for {reason}")
    for prio in LOSSLESS:
        for reason in ("POOL", "CAP", "QPLIMIT", "DROPMODE"):
            if env.model.drop_stats[prio][reason]:
                env.error(f"the model drops {env.model.drop_stats[prio][reason]} frames of priority {prio} "
                          f"for {reason}")
    not_forwarded = [record for record in env.driver.ports[0].sent if not record.outcome.forwarded]
    if not_forwarded:
        env.error(f"{len(not_forwarded)} frames not forwarded, first: {not_forwarded[0].outcome.reason}")
    for prio in range(8):
        if prio not in LOSSLESS and any((pfc["enables"] >> prio) & 1 for _, _, pfc in env.pfc_log):
            env.error(f"a PFC frame names priority {prio}")
    xoff_frames = sum(1 for _, _, pfc in env.pfc_log if any(pfc["times"]))
    env.model.port_stats[0]["PFC_XOFF_FRAMES"] = xoff_frames
    env.model.port_stats[0]["PFC_XON_FRAMES"] = len(env.pfc_log) - xoff_frames
    if env.xoff_latencies:
        env.log.info("XOFF request latency from the last beat: worst %d cycles over %d crossings",
                     max(env.xoff_latencies), len(env.xoff_latencies))
    else:
        env.error("no XOFF crossing was measured")
    env.log.info("PFC frames %d (%d with XOFF), partner pause cycles by priority %s, lapses %d",
                 len(env.pfc_log), xoff_frames, env.partner.paused_cycles, env.partner.lapses)
    for prio in paused:
        if not env.partner.paused_cycles[prio]:
            env.error(f"the partner never paused priority {prio}")
    await env.finish(qpns=QPNS, expect_pfc=True)


@cocotb.test()
async def crossing_at_refresh_expiry(dut):
    """Priority 4 crosses XOFF in the cycle that priority 3's refresh expires: one frame carries both."""
    env = PfcEnv(dut, seed=502)
    rng = random.Random(502)
    partner = env.partner
    psn = [0]

    async def body():
        await bring_up(env)
        env.host.pause = True
        env.grant_delay = lambda: 4

        # priority 3 into XOFF and held there by the stalled host
        while not env.model.queues[3].xoff:
            partner.add(3, roce_frame(rng, QP_PLAIN, 3, psn[0], length=1024))
            psn[0] += 1
            await wait_partner(env)
        await ClockCycles(dut.clk, 200)

        # priority 4 just below its threshold, with one 64-byte cell per frame
        crossing = packets.roce_sized(QP_FOUR, 1000, psn=0, tags=[(0x8100, 4, 14)])
        cells = -(-(len(crossing) + 4) // 64)
        for count in range((FLOOR + XOFF) // cells):
            partner.add(4, packets.roce_sized(QP_FOUR, 1000, psn=count + 1, tags=[(0x8100, 4, 14)]))
        await wait_partner(env)
        await ClockCycles(dut.clk, 100)
        if env.model.queues[4].xoff or env.model.queues[4].occupancy + cells <= FLOOR + XOFF:
            env.error(f"priority 4 at {env.model.queues[4].occupancy} cells is not one frame below XOFF")

        # refresh period as seen at the request
        await ClockCycles(dut.clk, 3 * REFRESH)
        rises = [cycle for cycle in env.req_rises if cycle > env.cycle - 3 * REFRESH]
        if len(rises) < 2:
            env.error(f"no refresh frames while priority 3 is held in XOFF (requests {rises})")
            env.check()
        period = rises[-1] - rises[-2]
        env.log.info("refresh frames every %d cycles", period)
        latency = max(env.xoff_latencies) if env.xoff_latencies else 4
        target = rises[-1] + period
        frames_before = len(env.pfc_log)
        partner.add(4, crossing, label="crossing", not_before=target - latency - 1)
        await ClockCycles(dut.clk, target - env.cycle + 500)

        near = [(cycle, grant, pfc) for cycle, grant, pfc in env.pfc_log[frames_before:]
                if abs(grant - target) < 200]
        env.log.info("frames around the expiry: %s", [(grant, hex(pfc["enables"]), pfc["times"][3],
                                                      pfc["times"][4]) for _, grant, pfc in near])
        if len(near) != 1:
            env.error(f"{len(near)} PFC frames within 200 cycles of the refresh expiry at {target}, one expected")
        elif not (near[0][2]["times"][3] and near[0][2]["times"][4]):
            env.error(f"the frame at the refresh expiry carries enables 0x{near[0][2]['enables']:02x}, "
                      f"times {near[0][2]['times']}, XOFF of priorities 3 and 4 expected")

        await env.drain_driven(quiet_cycles=20000)
        await check_end(env)

    await watchdog(body(), 300000)


@cocotb.test()
async def override_pauses_received_priority(dut):
    """Frames received on priority 3 for a QP scheduled on 5: PFC pauses 3, never 5, and nothing drops."""
    env = PfcEnv(dut, seed=503)
    partner = env.partner

    async def body():
        await bring_up(env)
        env.host.pause = True
        cells = -(-(1024 + 4) // 64)
        count = (FLOOR + XOFF) // cells + 8
        for index in range(count):
            partner.add(3, packets.roce_sized(QP_OVERRIDE, 1024, psn=index, tags=[(0x8100, 3, 13)]))
        await wait_partner(env)
        await ClockCycles(dut.clk, 2000)
        if not env.model.queues[3].xoff:
            env.error(f"the model does not hold priority 3 in XOFF at {env.model.queues[3].occupancy} cells")
        if not any(pfc["times"][3] for _, _, pfc in env.pfc_log):
            env.error(f"no PFC frame paused priority 3 after {count} frames of {cells} cells for the "
                      f"overridden QP, XOFF at {FLOOR + XOFF} cells")
        await env.drain_driven(quiet_cycles=20000)
        await check_end(env, paused=(3,))

    await watchdog(body(), 300000)
