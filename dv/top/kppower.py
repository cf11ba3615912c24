import random

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer

from kpenv import CLK_NS, CheckError, DrivenEnv, packets, regs
from kpmac import WIRE_OVERHEAD, wire_record
from kprx import pfc_frame

LINE_BYTES_PER_CYCLE = {1: 37.5, 4: 9.375}
LINE_GBPS = {1: 100.0, 4: 25.0}
BANKS = 8
BANK_CELLS = 2048
NUM_CELLS = 16384
CAP_CELLS = NUM_CELLS - 256
QPNS = (0x000C01, 0x000C02, 0x010C03, 0x020C04)

# a fifth of the reset value, so that the banks fall asleep within 7,000 cycles
SLEEP_IDLE_US = 20

# RoCEv2 payload sizes and weights: acknowledgements, short messages and
# segments of the 1024, 2048 and 4096 byte path MTUs
PAYLOAD_MIX = ((0, 30), (64, 10), (256, 10), (512, 10), (1024, 15), (2048, 10), (4096, 15))


# RC RDMA READ response First, Middle, Last and Only
READ_OPCODES = (0x0D, 0x0E, 0x0F, 0x10)


def cells_of(wire):
    return -(-len(wire) // 64)


class FrameMaker:
    """RoCEv2 frames of the payload mix, built once per shape and renumbered. With a read_share, that share of
    them are READ responses."""

    def __init__(self, rng, qpns=QPNS, mix=PAYLOAD_MIX, ipv6_share=0.25, read_share=0.0):
        self.rng = rng
        self.qpns = qpns
        self.sizes = [size for size, _ in mix]
        self.weights = [weight for _, weight in mix]
        self.ipv6_share = ipv6_share
        self.templates = {}
        self.psn = 0
        self.read_share = read_share
        self.reads = 0

    def frame(self, payload=None, qpn=None, ipv=None):
        if payload is None:
            payload = self.rng.choices(self.sizes, self.weights)[0]
        if qpn is None:
            qpn = self.rng.choice(self.qpns)
        if ipv is None:
            ipv = 6 if self.rng.random() < self.ipv6_share else 4
        opcode = packets.OP_RC_SEND_ONLY
        if self.read_share and self.rng.random() < self.read_share:
            opcode = self.rng.choice(READ_OPCODES)
            self.reads += 1
        key = (payload, qpn, ipv, opcode)
        if key not in self.templates:
            body = bytes((i * 11 + payload) & 0xFF for i in range(payload))
            self.templates[key] = packets.roce(qpn, payload=body, ipv=ipv, pad_to=60, opcode=opcode)
        self.psn += 1
        return packets.with_psn(self.templates[key], 14, self.psn)

    def wire(self, **kwargs):
        return packets.with_fcs(self.frame(**kwargs))


class PacedSource:
    """A port's frames at a share of its line rate, paced by a byte bucket."""

    def __init__(self, env, port, gbps, maker):
        self.env = env
        self.port = port
        self.bytes_per_cycle = gbps * CLK_NS / 8
        self.maker = maker
        self.on = False
        self.allow = lambda: True
        self.budget = 0.0
        self.last_cycle = None
        self.next_wire = None
        self.limit = None
        self.sent = 0

    def start(self, limit=None):
        self.on = True
        self.limit = limit
        self.sent = 0

    def stop(self):
        self.on = False

    def pending(self):
        return False

    def __call__(self, port, cycle):
        elapsed = 0 if self.last_cycle is None else cycle - self.last_cycle
        self.last_cycle = cycle
        if not self.on or (self.limit is not None and self.sent >= self.limit):
            self.budget = 0.0
            return None
        if self.next_wire is None:
            self.next_wire = self.maker.wire()

        # never bank more than one maximum frame, so a stall gives no burst
        need = len(self.next_wire) + WIRE_OVERHEAD
        self.budget = min(self.budget + elapsed * self.bytes_per_cycle, need + 9220)
        if self.budget < need or not self.allow():
            return None
        self.budget -= need
        wire, self.next_wire = self.next_wire, None
        self.sent += 1
        return wire_record(wire, port)


class ListSource:
    """Frames given in advance, sent back to back at line rate."""

    def __init__(self, records=()):
        self.records = list(records)

    def pending(self):
        return bool(self.records)

    def __call__(self, port, cycle):
        if not self.records:
            return None
        return self.records.pop(0)


class ClockController:
    """Clock of the testbench, which the Q-Channel side can stop between cycles."""

    def __init__(self, signal, period_ps=CLK_NS * 1000):
        self.signal = signal
        self.half = period_ps // 2
        self.running = True
        self.resume = Event()
        self.parked = Event()
        self.edges = 0

    async def run(self):
        while True:
            if not self.running:
                self.parked.set()
                await self.resume.wait()
                self.resume.clear()
                self.parked.clear()
            await Timer(self.half, "ps")
            self.signal.value = 1
            self.edges += 1
            await Timer(self.half, "ps")
            self.signal.value = 0

    async def stop(self):
        """Stops the clock low after the current cycle."""
        self.running = False
        await self.parked.wait()

    def start(self):
        self.running = True
        self.resume.set()


class Monitor:
    """The clock-enable monitor bound into kp_top, sampled once a cycle."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        try:
            handle = dut.u_cg_monitor
            self.total_q = handle.cg_total_q
            self.off_q = handle.cg_off_q
            self.banks_asleep = handle.cg_banks_asleep
            self.wfifo_count = handle.cg_wfifo_count
            self.port_rx_on = handle.cg_port_rx_on
            self.port_pfc_on = handle.cg_port_pfc_on
        except AttributeError as exc:
            raise CheckError(f"the clock-enable monitor u_cg_monitor is not in this build: {exc}") from None
        self.sleep_floor = None
        self.sleep_cycles = 0
        self.sleep_short = 0
        self.sleep_first_short = None
        self.sleep_min = BANKS
        self.wfifo_peak = 0
        self.wfifo_on = False
        self.listeners = []
        cocotb.start_soon(self._sample())

    def counts(self):
        return int(self.total_q.value), int(self.off_q.value)

    def asleep(self):
        return int(self.banks_asleep.value)

    async def _sample(self):
        clk = self.env.dut.clk
        while True:
            await RisingEdge(clk)
            if self.env.in_reset:
                continue
            if self.sleep_floor is not None:
                asleep = int(self.banks_asleep.value)
                self.sleep_cycles += 1
                self.sleep_min = min(self.sleep_min, asleep)
                if asleep < self.sleep_floor:
                    self.sleep_short += 1
                    if self.sleep_first_short is None:
                        self.sleep_first_short = (self.env.cycle, asleep)
            if self.wfifo_on:
                self.wfifo_peak = max(self.wfifo_peak, int(self.wfifo_count.value))
            for listener in self.listeners:
                listener()

    def watch_sleep(self, floor):
        self.sleep_floor = floor
        self.sleep_cycles = 0
        self.sleep_short = 0
        self.sleep_first_short = None
        self.sleep_min = BANKS

    def end_sleep_watch(self, label):
        floor = self.sleep_floor
        self.sleep_floor = None
        self.env.log.info("%s: %d cycles checked, fewest banks asleep %d, %d cycles below %d", label,
                          self.sleep_cycles, self.sleep_min, self.sleep_short, floor)
        if not self.sleep_cycles:
            self.env.error(f"{label}: no cycle was checked for bank sleep")
        if self.sleep_short:
            cycle, asleep = self.sleep_first_short
            self.env.error(f"{label}: {self.sleep_short} of {self.sleep_cycles} cycles with fewer than {floor} "
                           f"banks asleep, first at cycle {cycle} with {asleep}")


class PowerEnv(DrivenEnv):
    """Paced MAC driver on every port, the clock-enable monitor and, if asked, a stoppable clock."""

    def __init__(self, dut, seed, gated_clock=False):
        num_ports = len(dut.mac_rx_tvalid)
        mac_w = len(dut.mac_rx_tdata) // num_ports
        super().__init__(dut, seed, num_ports, mac_w, LINE_BYTES_PER_CYCLE[num_ports])
        self.rng = random.Random(seed)
        self.mac_w = mac_w
        self.clock = ClockController(dut.clk) if gated_clock else None
        self.monitor = None
        self.pfc_lossless = False
        self.pfc_grant_delay = 40
        self.pfc_grant_hold = False
        self.pfc_by_port = [[] for _ in range(num_ports)]

    async def reset(self, cycles=8):
        if self.clock is not None and not self.clock_started:
            self.dut.rst_n.value = 0
            await Timer(1, "ns")
            cocotb.start_soon(self.clock.run())
            self.clock_started = True
        await super().reset(cycles)

    async def _pfc_mac(self):
        """Grants each request after a delay, unless held, and collects the frames of every port."""
        dut = self.dut
        lanes = self.mac_w // 8
        dut.pfc_tready.value = (1 << self.num_ports) - 1
        waiting = [None] * self.num_ports
        frames = [bytearray() for _ in range(self.num_ports)]
        grant = 0
        # only this loop drives pfc_gnt, and a write of an unchanged value would wake the model once more
        driven = None
        while True:
            if grant != driven:
                dut.pfc_gnt.value = grant
                driven = grant
            await RisingEdge(dut.clk)
            grant = 0
            if self.in_reset:
                waiting = [None] * self.num_ports
                continue
            request = int(dut.pfc_req.value)
            if request and not self.pfc_lossless:
                self.error(f"pfc_req 0x{request:x} at cycle {self.cycle} with no lossless priority")
                self.pfc_lossless = True
            valid = int(dut.pfc_tvalid.value)
            if valid:
                last = int(dut.pfc_tlast.value)
                data = int(dut.pfc_tdata.value)
                keep = int(dut.pfc_tkeep.value)
            for port in range(self.num_ports):
                bit = 1 << port
                if valid & bit:
                    kept = bin((keep >> (lanes * port)) & ((1 << lanes) - 1)).count("1")
                    chunk = ((data >> (self.mac_w * port)) & ((1 << self.mac_w) - 1)).to_bytes(lanes, "little")
                    frames[port] += chunk[:kept]
                    if last & bit:
                        self.pfc_by_port[port].append((self.cycle, packets.parse_pfc(bytes(frames[port]))))
                        if len(frames[port]) != 60:
                            self.error(f"PFC frame of {len(frames[port])} bytes on port {port}")
                        frames[port] = bytearray()
                if request & bit and waiting[port] is None:
                    waiting[port] = self.cycle + self.pfc_grant_delay
                if waiting[port] is not None and self.cycle >= waiting[port] and not self.pfc_grant_hold:
                    grant |= bit
                    waiting[port] = None

    def count_pfc_frames(self):
        """The model's PFC counters follow the frames collected on the wire."""
        for port, frames in enumerate(self.pfc_by_port):
            xoff = sum(1 for _, frame in frames if any(frame["times"]))
            self.model.port_stats[port]["PFC_XOFF_FRAMES"] = xoff
            self.model.port_stats[port]["PFC_XON_FRAMES"] = len(frames) - xoff

    def attach_monitor(self):
        if self.monitor is None:
            self.monitor = Monitor(self)
        return self.monitor

    async def bring_up(self, shared_pool=14000, alpha=3, floor=32, ports=None, qpns=QPNS, sleep_idle=SLEEP_IDLE_US,
                       reset=True, telem=False, carve=0):
        if reset:
            await self.reset()
        await self.wait_init()
        await self.write(regs.SLEEP_IDLE, sleep_idle)
        await self.write(regs.SHARED_POOL, shared_pool)
        for port in range(self.num_ports):
            for prio in range(8):
                await self.write(regs.queue_reg(port, prio, regs.Q_ALPHA), alpha)
                await self.write(regs.queue_reg(port, prio, regs.Q_FLOOR), floor)
            if carve:
                await self.write(regs.port_reg(port, regs.P_CARVE), carve)
        await self.write(regs.COMMIT, 1)
        for qpn in qpns:
            await self.qp_install(qpn)
        if telem:
            for port in range(self.num_ports):
                await self.telem_enable(port, 1)
        await self.enable_ports((1 << self.num_ports) - 1 if ports is None else ports)

    def check_stamped(self):
        """With TELEM.EN set on every port before the traffic, every packet carries a trailer."""
        self.log.info("%d of %d packets stamped", len(self.stamps), self.received)
        if len(self.stamps) != self.received:
            self.error(f"{len(self.stamps)} of {self.received} packets carry a trailer with TELEM.EN set on every "
                       f"port")

    def check_carved(self, maker, carve):
        """Every READ response carved. The model releases a packet's cells only once the host has it, so the
        block's carve use never exceeds the model's, and no carve check the model passes can fail in the block."""
        stats = self.model.port_stats
        admitted = [stats[port]["CARVE_ADMIT"] for port in range(self.num_ports)]
        missed = [stats[port]["CARVE_MISS"] for port in range(self.num_ports)]
        self.log.info("CARVE %d a port: %d READ responses made, CARVE_ADMIT by port %s, CARVE_MISS by port %s", carve,
                      maker.reads, admitted, missed)
        if not sum(admitted):
            self.error("no READ response was carved")
        if sum(missed):
            self.error(f"READ responses missed the carve: {missed}")

    async def bank_status(self):
        status = await self.read(regs.STATUS)
        return (status >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF, (status >> regs.STATUS_BANK_LIVE_LSB) & 0xFF

    async def wait_banks_asleep(self, max_cycles=20000):
        """Waits until only bank 0 is awake, as SLEEP_IDLE of an empty buffer gives."""
        start = self.cycle
        while self.cycle - start < max_cycles:
            awake, live = await self.bank_status()
            if awake == 0x01:
                self.log.info("banks asleep after %d cycles: BANK_AWAKE 0x%02x, BANK_LIVE 0x%02x",
                              self.cycle - start, awake, live)
                return
            await ClockCycles(self.dut.clk, 512)
        raise CheckError(f"banks 1 to 7 did not sleep within {max_cycles} cycles of an empty buffer "
                         f"(BANK_AWAKE 0x{awake:02x})")

    def buffered_cells(self):
        """Cells of the frames the model expects and the host has not yet taken."""
        return sum(outcome.cells_used for queue in self.expected.values() for outcome in queue)

    async def wait_sources(self, sources):
        while any(source.on and (source.limit is None or source.sent < source.limit) for source in sources):
            await ClockCycles(self.dut.clk, 64)
        while self.driver.busy():
            await RisingEdge(self.dut.clk)


def check_forwarded(env, records, label):
    """Every record reached the model and was forwarded."""
    unseen = [record for record in records if record.outcome is None]
    dropped = [record for record in records if record.outcome is not None and not record.outcome.forwarded]
    if unseen:
        env.error(f"{label}: {len(unseen)} frames never reached the model")
    if dropped:
        env.error(f"{label}: the model drops {len(dropped)} frames, first for {dropped[0].outcome.reason}")


class PfcRxSource:
    """A paced source with a PFC frame on all eight priorities put ahead of its next frame every period cycles.

    The times are drawn so that each pause lasts between pause_cycles[0] and pause_cycles[1] cycles at the
    port's reset PFC_RX_RATE.
    """

    def __init__(self, inner, port, period, offset, rng, quantum, pause_cycles):
        self.inner = inner
        self.port = port
        self.period = period
        self.next_cycle = None
        self.offset = offset
        self.rng = rng
        self.quantum = quantum
        self.pause_cycles = pause_cycles
        self.records = []

    def pending(self):
        return self.inner.pending()

    def __call__(self, port, cycle):
        if not self.inner.on:
            self.next_cycle = None
            return self.inner(port, cycle)
        if self.next_cycle is None:
            self.next_cycle = cycle + self.offset
        if cycle < self.next_cycle:
            return self.inner(port, cycle)
        self.next_cycle += self.period
        low, high = (max(int(bound / self.quantum), 1) for bound in self.pause_cycles)
        times = [self.rng.randint(low, high) for _ in range(8)]
        record = wire_record(pfc_frame(times), port)
        record.kind = "pfc"
        self.records.append(record)
        return record


async def enable_pause_reception(rx, enables=0xFF):
    for port in range(rx.env.num_ports):
        await rx.write_enable(port, enables)


__all__ = ["PowerEnv", "PacedSource", "PfcRxSource", "ListSource", "FrameMaker", "Monitor", "ClockController",
           "check_forwarded", "enable_pause_reception", "cells_of", "LINE_GBPS", "LINE_BYTES_PER_CYCLE", "BANKS",
           "BANK_CELLS", "NUM_CELLS", "CAP_CELLS", "QPNS"]
