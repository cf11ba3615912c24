import math
import random
import struct
from fractions import Fraction

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from scapy.layers.l2 import Ether

from kpenv import packets, regs, watchdog
from kpmac import wire_record
from kppower import QPNS, PowerEnv
from test_top_qchannel import Channel, check_qactive, quiet_stop
from test_top_registers import (P_PFC_RX_EN, P_PFC_RX_LIMIT, P_PFC_RX_PAUSE, P_PFC_RX_STUCK, PFC_RX_FIRST_STAT,
                                PFC_RX_RATE_RESET, pfc_rx_stat)

PFC_DST = "01:80:c2:00:00:01"
PARTNER_MAC = "02:00:5e:10:20:30"
OPCODE_PFC = 0x0101
OPCODE_PAUSE = 0x0001
# bounds of the pause timers and of the enable, in cycles
PAUSE_LATENCY = 8
ENABLE_LATENCY = 8
WAKE_BOUND = 16
SETTLE_PS = 100
# counter slots from PFC_RX_FIRST_STAT: PFC_RX_FRAMES, CTRL_DISCARD, then PFC_RX_XOFF of each priority
FRAMES = 0
DISCARD = 1
XOFF = 2
# loads kept per priority, enough for frames every cycle within the 8-cycle bound
LOADS_KEPT = 12
ERRORS_SHOWN = 20


def pfc_frame(enables, times, dst=PFC_DST, opcode=OPCODE_PFC):
    body = struct.pack(">HH8H", opcode, enables, *times)
    return bytes(Ether(dst=dst, src=PARTNER_MAC, type=0x8808) / body).ljust(60, b"\x00")


class PauseWatch:
    """tx_pause of every port and priority judged each cycle against the bounds of PFC reception."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.ports = env.num_ports
        self.quantum = Fraction(131072, PFC_RX_RATE_RESET[self.ports])
        self.trace = []
        self.failures = 0
        self.checked = 0
        self.qactive_checked = 0
        self.bvalid_rises = []
        self.bvalid_q = 0
        self.reset()
        env.driver.beat_listeners.append(self.beat)
        cocotb.start_soon(self.run())

    def reset(self):
        self.enable = [0] * self.ports
        self.loose = {}
        self.loads = {}
        self.counts = [[0] * 10 for _ in range(self.ports)]
        self.accepted = []

    def beat(self, port, record, beat):
        control = getattr(record, "control", None)
        if control is None or (beat + 1) * self.env.driver.beat_bytes < len(record.wire):
            return
        cycle = self.env.cycle
        self.accepted.append((port, cycle, record))
        if control["acted"]:
            self.counts[port][FRAMES] += 1
            for prio in range(8):
                if control["enables"] >> prio & 1:
                    time = control["times"][prio]
                    loads = self.loads.setdefault((port, prio), [])
                    loads.append((cycle, time))
                    del loads[:-LOADS_KEPT]
                    if time:
                        self.counts[port][XOFF + prio] += 1
        else:
            self.counts[port][DISCARD] += 1

    def timer(self, key, cycle, index=None):
        """1 where the priority must be paused with its enable set, 0 where it must not, None in between."""
        loads = self.loads.get(key, ())
        index = len(loads) - 1 if index is None else index
        if index < 0:
            return 0
        start, time = loads[index]
        if cycle < start:
            return self.timer(key, cycle, index - 1)
        if cycle < start + PAUSE_LATENCY:
            # a reload of a running timer must not let the bit fall between the two
            before = self.timer(key, cycle, index - 1)
            return 1 if before == 1 and time else None
        if not time:
            return 0
        if cycle <= start + time * self.quantum:
            return 1
        if cycle >= start + (time + 1) * self.quantum + PAUSE_LATENCY:
            return 0
        return None

    def expected(self, port, prio, cycle):
        if cycle <= self.loose.get((port, prio), -1):
            return None
        if not self.enable[port] >> prio & 1:
            return 0
        return self.timer((port, prio), cycle)

    def last_end(self):
        """First cycle from which every timer has run out."""
        end = 0
        for loads in self.loads.values():
            start, time = loads[-1]
            end = max(end, math.ceil(start + (time + 1) * self.quantum) + PAUSE_LATENCY)
        return end

    def error(self, text):
        self.failures += 1
        if self.failures <= ERRORS_SHOWN:
            self.env.error(text)

    async def run(self):
        dut = self.dut
        env = self.env
        while True:
            await RisingEdge(dut.clk)
            cycle = env.cycle
            pause = int(dut.tx_pause.value)
            if int(dut.s_axil_bvalid.value) and not self.bvalid_q:
                self.bvalid_rises.append(cycle)
            self.bvalid_q = int(dut.s_axil_bvalid.value)
            if not self.trace or self.trace[-1][1] != pause:
                self.trace.append((cycle, pause))
            if env.in_reset:
                if pause:
                    self.error(f"tx_pause 0x{pause:x} in reset at cycle {cycle}")
                continue
            running = False
            for port in range(self.ports):
                for prio in range(8):
                    key = (port, prio)
                    if key in self.loads:
                        running = running or self.timer(key, cycle) == 1
                    want = self.expected(port, prio, cycle)
                    seen = pause >> (8 * port + prio) & 1
                    if want is not None and seen != want:
                        self.error(f"cycle {cycle}: tx_pause of port {port} priority {prio} is {seen}, {want} "
                                   f"expected ({self.describe(key)})")
            self.checked += 1
            if running:
                self.qactive_checked += 1
                if not int(dut.qactive.value):
                    self.error(f"cycle {cycle}: qactive low while a pause timer runs")

    def describe(self, key):
        loads = self.loads.get(key, [])[-3:]
        return (f"enable 0x{self.enable[key[0]]:02x}, loads (cycle, time) {loads}, quantum "
                f"{float(self.quantum):.3f} cycles")

    def value_at(self, cycle):
        value = 0
        for start, pause in self.trace:
            if start > cycle:
                break
            value = pause
        return value

    def bit_high_through(self, port, prio, first, last):
        """Cycles in first to last with the bit low, from the trace."""
        bit = 8 * port + prio
        low = []
        value = 0
        changes = iter(self.trace)
        pending = next(changes, None)
        for cycle in range(first, last + 1):
            while pending is not None and pending[0] <= cycle:
                value = pending[1]
                pending = next(changes, None)
            if not value >> bit & 1:
                low.append(cycle)
        return low

    async def write_enable(self, port, mask):
        """PFC_RX_EN of a port; the changed bits are not judged until 8 cycles after bvalid rises."""
        env = self.env
        changed = self.enable[port] ^ mask
        start = env.cycle
        for prio in range(8):
            if changed >> prio & 1:
                self.loose[(port, prio)] = float("inf")
        await env.write(regs.port_reg(port, P_PFC_RX_EN), mask)
        rises = [cycle for cycle in self.bvalid_rises if cycle >= start]
        bvalid = rises[0] if rises else env.cycle
        self.enable[port] = mask
        for prio in range(8):
            if changed >> prio & 1:
                self.loose[(port, prio)] = bvalid + ENABLE_LATENCY
        return start, bvalid


class RxEnv(PowerEnv):
    """The power testbench with a stoppable clock, control frames kept from the model and tx_pause watched."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, gated_clock=True)
        self.watch = PauseWatch(self)

    def _model_receive(self, record):
        if getattr(record, "control", None) is not None:
            record.outcome = None
            return
        super()._model_receive(record)

    async def reset(self, cycles=8):
        self.watch.reset()
        await super().reset(cycles)

    def control(self, port, enables=0, times=(0,) * 8, dst=PFC_DST, opcode=OPCODE_PFC, not_before=None):
        """Queues a 64-byte control frame; only a PFC opcode to the PFC address is acted on here."""
        record = wire_record(packets.with_fcs(pfc_frame(enables, times, dst, opcode)), port)
        record.control = {"acted": dst == PFC_DST and opcode == OPCODE_PFC, "enables": enables, "times": tuple(times)}
        record.not_before = not_before
        self.mac_queues[port].append(record)
        return record

    def data(self, port, length, psn):
        record = wire_record(packets.with_fcs(packets.roce_sized(QPNS[port % len(QPNS)], length, psn=psn)), port)
        self.mac_queues[port].append(record)
        return record

    async def accepted(self, record, limit=20000):
        for _ in range(limit):
            if record.end_cycle is not None:
                return record.end_cycle
            await RisingEdge(self.dut.clk)
        self.error(f"a control frame on port {record.port} was not accepted in {limit} cycles")
        return self.cycle

    async def mac_idle(self):
        while any(queue.frames for queue in self.mac_queues) or self.driver.busy():
            await RisingEdge(self.dut.clk)

    async def port_idle(self, port):
        while self.mac_queues[port].frames or self.driver.ports[port].frame is not None:
            await RisingEdge(self.dut.clk)

    async def until(self, cycle):
        if cycle > self.cycle:
            await ClockCycles(self.dut.clk, cycle - self.cycle)

    async def check_counters(self):
        # the pause reception counters are judged from the control frames sent, in check_pause_counters
        for name, addr in self.model.counter_addrs():
            if "PFC_RX" in name or "CTRL_DISCARD" in name:
                continue
            seen = await self.read64(addr)
            expected = self.model.counter(addr)
            if seen != expected:
                self.error(f"counter {name} at 0x{addr:04x}: read {seen}, model {expected}")

    async def check_pause_counters(self):
        names = ["PFC_RX_FRAMES", "CTRL_DISCARD"] + [f"PFC_RX_XOFF[{prio}]" for prio in range(8)]
        for port in range(self.num_ports):
            for offset, name in enumerate(names):
                seen = await self.read64(pfc_rx_stat(port, PFC_RX_FIRST_STAT + offset))
                want = self.watch.counts[port][offset]
                if seen != want:
                    self.error(f"port {port}: {name} reads {seen}, {want} frames sent")

    async def end(self):
        await self.mac_idle()
        await self.until(self.watch.last_end() + 4)
        for port in range(self.num_ports):
            value = await self.read(regs.port_reg(port, P_PFC_RX_PAUSE))
            if value:
                self.error(f"port {port}: PFC_RX_PAUSE 0x{value:02x} after every timer ran out")
        await self.check_pause_counters()
        self.log.info("tx_pause judged in %d cycles, qactive in %d cycles with a timer running",
                      self.watch.checked, self.watch.qactive_checked)
        await self.finish(qpns=QPNS)


def time_for(env, cycles):
    """Pause time in quanta that lasts about the given cycles."""
    return max(1, int(cycles / env.watch.quantum))


async def enable_all(env, mask=0xFF):
    for port in range(env.num_ports):
        await env.watch.write_enable(port, mask)


# design review row P3
async def disable_in_mid_pause(env, port, busy_port=None):
    watch = env.watch
    time = time_for(env, 4000)
    prio = 3
    times = [0] * 8
    times[prio] = time
    times[5] = 40
    psn = 0

    # data on another port throughout, if asked
    feeding = {"on": busy_port is not None}

    async def feed():
        nonlocal psn
        while feeding["on"]:
            if len(env.mac_queues[busy_port].frames) < 4:
                env.data(busy_port, env.rng.randint(64, 1500), psn)
                psn += 1
            await ClockCycles(env.dut.clk, 16)

    feeder = cocotb.start_soon(feed()) if busy_port is not None else None
    first = await env.accepted(env.control(port, enables=1 << prio | 1 << 5, times=times))
    for index in range(3):
        env.data(port, 200 + 300 * index, 100 + index)
    if busy_port is None:
        await env.mac_idle()
    await env.until(math.ceil(first + 41 * watch.quantum) + PAUSE_LATENCY + 2)
    paused = await env.read(regs.port_reg(port, P_PFC_RX_PAUSE))
    if paused != 1 << prio:
        env.error(f"port {port}: PFC_RX_PAUSE 0x{paused:02x} in mid-pause, 0x{1 << prio:02x} expected")

    # the port is disabled, the partner keeps refreshing, and data frames of the port are discarded
    await env.enable_ports(((1 << env.num_ports) - 1) & ~(1 << port))
    last = first
    for refresh in range(4):
        await env.until(last + int(time * watch.quantum) // 2)
        for index in range(2):
            env.data(port, 100 + 700 * index, 200 + 10 * refresh + index)
        if refresh == 1:
            env.control(port, enables=0xFFFF, times=(0x4000,) * 8, opcode=OPCODE_PAUSE)
        last = await env.accepted(env.control(port, enables=1 << prio, times=[time] * 8))
    await env.port_idle(port)
    low = watch.bit_high_through(port, prio, first + PAUSE_LATENCY, last + int(time * watch.quantum))
    if low:
        env.error(f"port {port}: priority {prio} released in {len(low)} cycles during the refreshes, first {low[0]}")
    end = math.ceil(last + (time + 1) * watch.quantum) + PAUSE_LATENCY
    await env.until(end + 2)
    if watch.value_at(end) >> (8 * port + prio) & 1:
        env.error(f"port {port}: priority {prio} still paused at cycle {end}, after the bound of the last refresh")
    feeding["on"] = False
    if feeder is not None:
        await feeder

    # enabled again, the port receives
    await env.enable_ports((1 << env.num_ports) - 1)
    for index in range(3):
        env.data(port, 300 + 100 * index, 300 + index)
    await env.end()


@cocotb.test()
async def disable_in_mid_pause_idle(dut):
    """A port disabled in mid-pause, with refreshes and data frames, the other ports idle."""
    env = RxEnv(dut, seed=931)

    async def body():
        await env.bring_up()
        await enable_all(env)
        await disable_in_mid_pause(env, env.num_ports - 1 if env.num_ports == 1 else 2)

    await watchdog(body(), 400000)


@cocotb.test()
async def disable_in_mid_pause_busy(dut):
    """A port disabled in mid-pause while another port carries data (one port alone in KP1)."""
    env = RxEnv(dut, seed=932)

    async def body():
        await env.bring_up()
        await enable_all(env)
        busy = None if env.num_ports == 1 else 3
        await disable_in_mid_pause(env, 0 if env.num_ports == 1 else 1, busy_port=busy)

    await watchdog(body(), 400000)


# design review row P4
@cocotb.test()
async def reset_in_mid_pause(dut):
    """A reset in mid-pause drops tx_pause, and frames after it, the first held through the QP clear, are acted on."""
    env = RxEnv(dut, seed=933)
    watch = env.watch

    async def body():
        await env.bring_up()
        await enable_all(env)
        time = time_for(env, 6000)
        for port in range(env.num_ports):
            env.control(port, enables=0x81, times=[time] + [0] * 6 + [time])
        await env.mac_idle()
        await ClockCycles(dut.clk, 20)
        if int(dut.tx_pause.value) != int("81" * env.num_ports, 16):
            env.error(f"tx_pause 0x{int(dut.tx_pause.value):x} before the reset")

        # reset with the pause running; the watch wants tx_pause low in reset and after it
        await env.reset()
        after = int(dut.tx_pause.value)
        await RisingEdge(dut.clk)
        if after or int(dut.tx_pause.value):
            env.error(f"tx_pause 0x{after:x} then 0x{int(dut.tx_pause.value):x} in the first cycles after reset")

        # the MAC idles 16 cycles, then offers a frame that waits through the clear
        await ClockCycles(dut.clk, 4)
        await enable_all(env)
        await ClockCycles(dut.clk, 30)
        first = []
        for port in range(env.num_ports):
            first.append(env.control(port, enables=1 << (port + 1), times=[time_for(env, 1500)] * 8))
        ready_cycle = None
        while ready_cycle is None:
            await RisingEdge(dut.clk)
            if int(dut.mac_rx_tready.value):
                ready_cycle = env.cycle
        if not all(record.start_cycle is None or record.start_cycle >= ready_cycle for record in first):
            env.error("a held frame was taken before mac_rx_tready rose")
        for record in first:
            end = await env.accepted(record)
            env.log.info("port %d: frame held through the clear accepted %d cycles after tready rose", record.port,
                         end - ready_cycle)
            if end - ready_cycle > env.driver.beats(record):
                env.error(f"port {record.port}: held frame ends {end - ready_cycle} cycles after tready rose")
        await env.wait_init()
        await env.bring_up(reset=False)
        for port in range(env.num_ports):
            env.control(port, enables=0x40, times=[time_for(env, 800)] * 8)
            env.control(port, enables=0x40, times=[0] * 8)
            env.control(port, enables=0x10, times=[7] * 8)
        await env.end()

    await watchdog(body(), 400000)


# design review row P5
async def request_denied(env, channel, label):
    await channel.request_stop(f"{label}, request", expect_accept=False)
    for _ in range(20):
        await RisingEdge(env.dut.clk)
        if channel.outputs() != (1, 1):
            env.error(f"{label}: qacceptn and qdeny {channel.outputs()} while the denied request is held")
            break
    await channel.end_request(f"{label}, withdrawn")


@cocotb.test()
async def qchannel_with_pause_timers(dut):
    """Stops denied while a timer runs, with and without PFC_RX_EN, then accepted; a frame during the stop wakes it."""
    env = RxEnv(dut, seed=934)
    watch = env.watch
    channel = Channel(env)
    port = env.num_ports - 1

    async def body():
        await env.bring_up()
        await enable_all(env)

        # a running timer denies a stop, and qactive is high through it
        time = time_for(env, 3000)
        start = await env.accepted(env.control(port, enables=1 << 2, times=[time] * 8))
        await ClockCycles(dut.clk, 40)
        if not int(dut.qactive.value):
            env.error("qactive low while a pause timer runs")
        await request_denied(env, channel, "pause running")
        await env.until(watch.last_end() + 4)
        del start

        # the same with PFC_RX_EN clear, so that tx_pause stays low
        await watch.write_enable(port, 0)
        await env.accepted(env.control(port, enables=1 << 2, times=[time] * 8))
        await ClockCycles(dut.clk, 40)
        if int(dut.tx_pause.value):
            env.error(f"tx_pause 0x{int(dut.tx_pause.value):x} with PFC_RX_EN clear")
        await request_denied(env, channel, "timer running, reception disabled")
        await env.until(watch.last_end() + 4)

        # no timer runs: a stop is accepted with reception enabled
        await watch.write_enable(port, 0xFF)
        await env.drain()
        if not await quiet_stop(env, channel, "timers idle"):
            await env.end()
            return

        # a PFC frame offered with the clock stopped raises qactive from its tvalid
        record = wire_record(packets.with_fcs(pfc_frame(1 << 6, [time_for(env, 2000)] * 8)), port)
        record.control = {"acted": True, "enables": 1 << 6, "times": (time_for(env, 2000),) * 8}
        stream = env.driver.ports[port]
        record.beat_cycles = []
        stream.frame, stream.beat, stream.valid = record, 0, True
        stream.sent.append(record)
        env.driver._drive()
        await check_qactive(env, "mac_rx_tvalid of a PFC frame")

        # the controller starts the clock, then raises qreqn between two edges
        await Timer(30, "ns")
        env.clock.start()
        await ClockCycles(dut.clk, 3)
        await Timer(channel.rng.randint(300, 2700), "ps")
        dut.qreqn.value = 1
        await RisingEdge(dut.clk)
        first_edge = env.cycle
        paused_after = accepted_after = None
        for edge in range(0, 40):
            if edge:
                await RisingEdge(dut.clk)
            await Timer(SETTLE_PS, "ps")
            if accepted_after is None and int(dut.qacceptn.value):
                accepted_after = edge
            if paused_after is None and int(dut.tx_pause.value) >> (8 * port + 6) & 1:
                paused_after = edge
                break
        env.port_up = True
        env.log.info("qreqn high at edge %d: qacceptn rose %s and tx_pause %s edges later (bound %d)", first_edge,
                     accepted_after, paused_after, WAKE_BOUND)
        if accepted_after is None or accepted_after > 2:
            env.error(f"qacceptn rose {accepted_after} edges after the first edge with qreqn high")
        if paused_after is None or paused_after > WAKE_BOUND:
            env.error(f"tx_pause of the frame offered in the stop rose {paused_after} edges after the first edge with "
                      f"qreqn high, bound {WAKE_BOUND}")
        await env.end()

    await watchdog(body(), 400000)


@cocotb.test()
async def same_cycle_on_every_port(dut):
    """Frames whose last beats are accepted in the same cycle on every port, back to back at the beat rate."""
    env = RxEnv(dut, seed=935)
    rng = random.Random(935)
    count = 16

    async def body():
        await env.bring_up()
        await enable_all(env)
        for port in range(env.num_ports):
            env.driver.set_rate(port, None)
        short = time_for(env, 60)
        records = [[] for _ in range(env.num_ports)]
        for index in range(count):
            for port in range(env.num_ports):
                if index == count - 1:
                    enables, times = 0xFF, [time_for(env, 1500 + 200 * port + 50 * prio) for prio in range(8)]
                else:
                    enables = rng.randint(0, 0xFFFF)
                    times = [rng.choice((0, 1, short, rng.randint(0, 0xFFFF) & 0x3FF)) for _ in range(8)]
                records[port].append(env.control(port, enables=enables, times=times))
        await env.mac_idle()
        for index in range(count):
            ends = {records[port][index].end_cycle for port in range(env.num_ports)}
            if len(ends) != 1:
                env.error(f"frame {index} ends in cycles {sorted(ends)} on the ports, one cycle expected")
        gaps = [later.end_cycle - earlier.end_cycle for earlier, later in zip(records[0], records[0][1:])]
        if any(gap != env.driver.beats(records[0][0]) for gap in gaps):
            env.error(f"frames not back to back: gaps {gaps}")

        # after the burst every priority holds the long time of the last frame
        await ClockCycles(dut.clk, 40)
        for port in range(env.num_ports):
            value = await env.read(regs.port_reg(port, P_PFC_RX_PAUSE))
            if value != 0xFF:
                env.error(f"port {port}: PFC_RX_PAUSE 0x{value:02x} after the burst, 0xff expected")
        await env.end()

    await watchdog(body(), 400000)


async def enable_meets_frame(env, port, prio, offset, setting):
    """A PFC_RX_EN write started offset cycles from the expected last-beat cycle of a frame of one priority."""
    watch = env.watch
    time = time_for(env, 600)
    other = 0xFF & ~(1 << prio)
    await watch.write_enable(port, other if setting else 0xFF)
    await ClockCycles(env.dut.clk, 20)
    start = env.cycle + 30
    record = env.control(port, enables=1 << prio, times=[time] * 8, not_before=start)
    expected_end = start + 1 + env.driver.beats(record) - 1
    await env.until(expected_end + offset)
    write_start, bvalid = await watch.write_enable(port, 0xFF if setting else other)
    end = await env.accepted(record)
    if end != expected_end:
        env.log.info("frame ended at %d, %d expected", end, expected_end)
    if not setting:
        # the load took place: enabling again pauses the priority for the rest of its time
        await env.until(end + int(time * watch.quantum) // 2)
        await watch.write_enable(port, 0xFF)
    await env.until(watch.last_end() + 4)
    return write_start - end, bvalid - end


@cocotb.test()
async def enable_write_meets_frame(dut):
    """A PFC_RX_EN write whose effect lands around the cycle a frame is acted on, setting and clearing the bit."""
    env = RxEnv(dut, seed=936)

    async def body():
        await env.bring_up()
        await enable_all(env)
        port = env.num_ports - 1
        for setting in (True, False):
            for offset in range(-12, 5):
                write, bvalid = await enable_meets_frame(env, port, 4, offset, setting)
                env.log.info("%s PFC_RX_EN: write started %d and bvalid rose %d cycles from the frame's last beat",
                             "setting" if setting else "clearing", write, bvalid)
        await env.end()

    await watchdog(body(), 600000)
