import random
from bisect import bisect_right

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer
from cocotb.utils import get_sim_time

from kpenv import CLK_NS, packets, regs, watchdog
from kpmac import wire_record
from kppower import LINE_BYTES_PER_CYCLE, QPNS, SLEEP_IDLE_US, ClockController
from kprx import HIGH, LOW, PRIOS, SETTLE, PfcRxEnv, accept_cycle, pause_bounds, pause_frame, pfc_frame, stuck_window
from test_top_qchannel import Channel, check_qactive, quiet_stop

WAKE_BOUND = 16
STUCK_LIMIT_US = 20
SETTLE_PS = 100
PERIOD_PS = CLK_NS * 1000


class GatedClock(ClockController):
    """The stoppable clock, which keeps where each run of edges starts so that cycles count edges."""

    def __init__(self, signal):
        super().__init__(signal)
        # (time of the first edge after a restart, its edge index)
        self.restarts = []

    def start(self):
        if not self.running and self.parked.is_set():
            self.restarts.append((round(get_sim_time("ps")) + self.half, self.edges + 1))
        super().start()


class QactiveWatch:
    """qactive high in every cycle in which a pause timer must run, whatever PFC_RX_EN holds."""

    def __init__(self, env):
        self.env = env
        self.timers = env.rx.timers
        self.checked = 0
        self.reported = 0
        self.until = 0
        self.loaded = set()
        self.wake = Event()
        env.driver.frame_listeners.append(self._frame_end)
        cocotb.start_soon(self._run())

    def _frame_end(self, port, record, cycle):
        accept = getattr(record, "accept_cycle", None)
        if accept is None or record.cut:
            return
        for prio in range(PRIOS):
            load = self.timers.last_load(port, prio)
            if load is not None and load.cycle == accept and load.time:
                self.loaded.add((port, prio))
                self.until = max(self.until, pause_bounds(load.cycle, load.time, load.rate)[0])
        self.wake.set()

    def _running(self, cycle):
        for port, prio in sorted(self.loaded):
            load = self.timers.last_load(port, prio)
            # only a load with a time above zero whose bound has not passed can require a running timer
            if load is None or not load.time or pause_bounds(load.cycle, load.time, load.rate)[0] < cycle - 2:
                self.loaded.discard((port, prio))
                continue
            if self.timers.timer(port, prio, cycle) == HIGH:
                return True
        return False

    async def _run(self):
        env = self.env
        clk = env.dut.clk
        while True:
            if env.edge_index() > self.until:
                self.wake.clear()
                await self.wake.wait()
                continue
            await RisingEdge(clk)
            if env.in_reset:
                continue
            cycle = env.edge_index()

            # one cycle of slack either side, for where the edge samples qactive
            if not all(self._running(c) for c in (cycle - 1, cycle, cycle + 1)):
                continue
            self.checked += 1
            if not int(env.dut.qactive.value):
                self.reported += 1
                if self.reported <= 4:
                    env.error(f"qactive low in cycle {cycle} while a pause timer must run")


class SysEnv(PfcRxEnv):
    """Pause reception checks with a stoppable clock, the MAC paced at the line rate and QPs installed."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed)
        self.clock = GatedClock(dut.clk)
        for port in range(self.num_ports):
            self.driver.set_rate(port, LINE_BYTES_PER_CYCLE[self.num_ports])
        self.qactive = QactiveWatch(self)

    # cycles count the edges the clock gave, across stops
    def edge_index(self, time_ps=None):
        time_ps = round(get_sim_time("ps") if time_ps is None else time_ps)
        if self.first_edge_ps is None or time_ps < self.first_edge_ps:
            return 0
        runs = [(self.first_edge_ps, 1)] + self.clock.restarts
        position = bisect_right([start for start, _ in runs], time_ps) - 1
        start, first = runs[position]
        index = first + (time_ps - start) // PERIOD_PS
        if position + 1 < len(runs):
            return min(index, runs[position + 1][1] - 1)
        if not self.clock.running and self.clock.parked.is_set():
            return min(index, self.clock.edges)
        return index

    def edge_time(self, index):
        runs = [(self.first_edge_ps, 1)] + self.clock.restarts
        position = max(bisect_right([first for _, first in runs], index) - 1, 0)
        start, first = runs[position]
        time_ps = start + (index - first) * PERIOD_PS
        if position + 1 == len(runs) and self.clock.parked.is_set() and index > self.clock.edges:
            # an edge still to come after a stop: the soonest a restart can give it
            time_ps = max(time_ps, round(get_sim_time("ps")) + self.clock.half +
                          (index - self.clock.edges - 1) * PERIOD_PS)
        return time_ps

    async def reset(self, cycles=8):
        if not self.clock_started:
            self.dut.rst_n.value = 0
            await Timer(1, "ns")
            cocotb.start_soon(self.clock.run())
            self.clock_started = True
        await super().reset(cycles)

    async def bring_up(self, reset=True):
        if reset:
            await self.reset()
        await self.wait_init()
        await self.write(regs.SLEEP_IDLE, SLEEP_IDLE_US)
        await self.write(regs.SHARED_POOL, 14000)
        for port in range(self.num_ports):
            for prio in range(PRIOS):
                await self.write(regs.queue_reg(port, prio, regs.Q_ALPHA), 3)
                await self.write(regs.queue_reg(port, prio, regs.Q_FLOOR), 32)
        await self.write(regs.COMMIT, 1)
        for qpn in QPNS:
            await self.qp_install(qpn)
        await self.enable((1 << self.num_ports) - 1)

    def data(self, port, length, psn):
        wire = packets.with_fcs(packets.roce_sized(QPNS[port % len(QPNS)], length, psn=psn))
        return self.queue(port, wire)

    async def accepted(self, record, limit=20000):
        for _ in range(limit):
            if record.end_cycle is not None:
                return accept_cycle(record)
            await RisingEdge(self.dut.clk)
        self.error(f"a control frame on port {record.port} was not accepted in {limit} cycles")
        return self.edge_index()

    async def mac_idle(self):
        while any(queue.frames for queue in self.mac_queues) or self.driver.busy():
            await RisingEdge(self.dut.clk)

    async def port_idle(self, port):
        while self.mac_queues[port].frames or self.driver.ports[port].frame is not None:
            await RisingEdge(self.dut.clk)

    async def until(self, cycle):
        if cycle > self.edge_index():
            await ClockCycles(self.dut.clk, cycle - self.edge_index())

    async def end(self):
        await RisingEdge(self.dut.clk)
        await Timer(SETTLE_PS, "ps")
        if self.edge_index() != self.cycle:
            self.error(f"cycle {self.edge_index()} by the clock's runs, {self.cycle} edges counted")
        await self.mac_idle()
        await self.rx.wait_idle()
        for port in range(self.num_ports):
            await read_pause(self, port, "after every timer ran out")
        self.log.info("tx_pause checked to cycle %d with %d violations, qactive in %d cycles with a timer running",
                      self.nic.checked, self.nic.violations, self.qactive.checked)
        await self.finish(qpns=QPNS)


def time_for(env, cycles, port=0):
    """Pause time in quanta that lasts about the given cycles."""
    return max(1, int(cycles / env.rx.quantum(port)))


def fixed_bits(env, port, first, last):
    """Bits of the port that the timers require high, and low, in every cycle from first to last."""
    high = low = 0xFF
    for cycle in range(first, last + 1):
        for prio in range(PRIOS):
            wanted = env.rx.timers.expect(port, prio, cycle)
            if wanted != HIGH:
                high &= ~(1 << prio)
            if wanted != LOW:
                low &= ~(1 << prio)
    return high, low


def check_bits(env, port, seen, first, last, label):
    high, low = fixed_bits(env, port, first, last)
    free = 0xFF & ~(high | low)
    if free:
        env.error(f"{label}: port {port} is looked at in cycles {first} to {last}, where the bounds leave bits "
                  f"0x{free:02x} free")
    if seen & low or ~seen & high:
        env.error(f"{label}: port {port} shows 0x{seen:02x}, the timers require 0x{high:02x} (free 0x{free:02x})")


async def read_pause(env, port, label):
    """PFC_RX_PAUSE, against tx_pause and against the bits that the timers fix over the read."""
    first = env.edge_index() + 1
    seen = await env.rx.check_pause_register(port)
    check_bits(env, port, seen, first, env.edge_index(), f"{label}, PFC_RX_PAUSE")
    return seen


async def check_tx_pause(env, label):
    """tx_pause of every port in the next cycle, against the bits that the timers fix there."""
    await Timer(SETTLE_PS, "ps")
    cycle = env.edge_index() + 1
    value = int(env.dut.tx_pause.value)
    for port in range(env.num_ports):
        check_bits(env, port, value >> (8 * port) & 0xFF, cycle, cycle, f"{label}, tx_pause")
    return value


def bit_at(env, port, prio, cycle):
    """The bit in a past cycle, from the rises and falls that the NIC transmit monitor saw."""
    rises = [c for c in env.nic.rises[port][prio] if c <= cycle]
    falls = [c for c in env.nic.falls[port][prio] if c <= cycle]
    return int(bool(rises) and (not falls or rises[-1] > falls[-1]))


def low_between(env, port, prio, first, last):
    """Falls of the bit in first to last, and whether it was low at first."""
    falls = [c for c in env.nic.falls[port][prio] if first < c <= last]
    return falls, not bit_at(env, port, prio, first)


async def enable_all(env, mask=0xFF):
    for port in range(env.num_ports):
        await env.rx.write_enable(port, mask)


# design review row P3
async def disable_in_mid_pause(env, port, busy_port=None):
    rx = env.rx
    quantum = rx.quantum(port)
    time = time_for(env, 4000, port)
    prio = 3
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

    # the refreshes hold the pause past PFC_RX_LIMIT, which must set PFC_RX_STUCK once
    stuck_addr = regs.port_reg(port, regs.P_PFC_RX_STUCK)
    await env.write(regs.port_reg(port, regs.P_PFC_RX_LIMIT), STUCK_LIMIT_US)
    await env.write(regs.INT_ENABLE, 1 << regs.INT_PFC_RX_STUCK)
    irq = cocotb.start_soon(env.irq_rise())

    feeder = cocotb.start_soon(feed()) if busy_port is not None else None
    first = await env.accepted(env.queue(port, pfc_frame({prio: time, 5: 40})))
    for index in range(3):
        env.data(port, 200 + 300 * index, 100 + index)
    if busy_port is None:
        await env.mac_idle()
    await env.until(int(first + 41 * quantum) + SETTLE + 3)
    paused = await read_pause(env, port, "in mid-pause")
    if paused != 1 << prio:
        env.error(f"port {port}: PFC_RX_PAUSE 0x{paused:02x} in mid-pause, 0x{1 << prio:02x} expected")

    # the port is disabled, the partner keeps refreshing, and data frames of the port are discarded
    await env.enable(((1 << env.num_ports) - 1) & ~(1 << port))
    last = first
    for refresh in range(4):
        await env.until(last + int(time * quantum) // 2)
        for index in range(2):
            env.data(port, 100 + 700 * index, 200 + 10 * refresh + index)
        if refresh == 1:
            env.queue(port, pause_frame(0x4000))
        last = await env.accepted(env.queue(port, pfc_frame([time] * PRIOS, enables=1 << prio)))
    await env.port_idle(port)
    high_end, low_from = pause_bounds(last, time, rx.timers.rate[port])
    await env.until(low_from + 2)
    falls, low_at_start = low_between(env, port, prio, first + SETTLE, high_end)
    if falls or low_at_start:
        env.error(f"port {port}: priority {prio} released during the refreshes (low from cycle "
                  f"{first + SETTLE if low_at_start else falls[0]}), high required to cycle {high_end}")
    if bit_at(env, port, prio, low_from):
        env.error(f"port {port}: priority {prio} still paused at cycle {low_from}, after the bound of the last refresh")
    rises = [cycle for cycle in env.nic.rises[port][prio] if cycle > first]
    status = await env.read(stuck_addr)
    if not irq.done() or not rises:
        env.error(f"port {port}: no PFC_RX_STUCK interrupt in a pause held past PFC_RX_LIMIT by refreshes "
                  f"(PFC_RX_STUCK 0x{status:02x})")
        irq.cancel()
    else:
        earliest, latest = stuck_window(rises[0], STUCK_LIMIT_US, env.model.regs[regs.TICK_DIV])
        env.log.info("stuck set in cycle rise + %d, bound %d to %d", irq.result() - rises[0], earliest - rises[0],
                     latest - rises[0])
        if not earliest <= irq.result() <= latest:
            env.error(f"port {port}: PFC_RX_STUCK set in cycle {irq.result()}, outside {earliest} to {latest}")
        if status != 1 << prio:
            env.error(f"port {port}: PFC_RX_STUCK 0x{status:02x} after the held pause, 0x{1 << prio:02x} expected")
        env.model.pfc_rx_stuck(port, prio)
    await env.write(stuck_addr, 0xFF)
    await env.write(regs.INT_STATUS, 1 << regs.INT_PFC_RX_STUCK)
    await env.write(regs.INT_ENABLE, 0)
    await env.write(regs.port_reg(port, regs.P_PFC_RX_LIMIT), 0)
    feeding["on"] = False
    if feeder is not None:
        await feeder

    # enabled again, the port receives
    await env.enable((1 << env.num_ports) - 1)
    for index in range(3):
        env.data(port, 300 + 100 * index, 300 + index)
    await env.end()


@cocotb.test()
async def disable_in_mid_pause_idle(dut):
    """A port disabled in mid-pause, with refreshes and data frames, the other ports idle."""
    env = SysEnv(dut, seed=931)

    async def body():
        await env.bring_up()
        await enable_all(env)
        await disable_in_mid_pause(env, env.num_ports - 1 if env.num_ports == 1 else 2)

    await watchdog(body(), 400000)


@cocotb.test()
async def disable_in_mid_pause_busy(dut):
    """A port disabled in mid-pause while another port carries data (one port alone in KP1)."""
    env = SysEnv(dut, seed=932)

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
    env = SysEnv(dut, seed=933)

    async def body():
        await env.bring_up()
        await enable_all(env)
        time = time_for(env, 6000)
        for port in range(env.num_ports):
            env.queue(port, pfc_frame({0: time, 7: time}))
        await env.mac_idle()
        await ClockCycles(dut.clk, 20)
        before = await check_tx_pause(env, "before the reset")
        if before != int("81" * env.num_ports, 16):
            env.error(f"tx_pause 0x{before:x} before the reset")

        # reset with the pause running; tx_pause is low in reset and after it
        # The reset starts at an edge, because between edges the NIC transmit monitor judges the cycle under way
        # by the cleared timers before the reset has reached tx_pause.
        await RisingEdge(dut.clk)
        await env.reset()
        await Timer(SETTLE_PS, "ps")
        after = int(dut.tx_pause.value)
        await RisingEdge(dut.clk)
        await Timer(SETTLE_PS, "ps")
        if after or int(dut.tx_pause.value):
            env.error(f"tx_pause 0x{after:x} then 0x{int(dut.tx_pause.value):x} in the first cycles after reset")

        # the MAC idles 16 cycles, then offers a frame that waits through the clear
        await ClockCycles(dut.clk, 4)
        await enable_all(env)
        await ClockCycles(dut.clk, 30)
        first = []
        for port in range(env.num_ports):
            first.append(env.queue(port, pfc_frame([time_for(env, 1500)] * PRIOS, enables=1 << (port + 1))))
        ready_cycle = None
        while ready_cycle is None:
            await RisingEdge(dut.clk)
            if int(dut.mac_rx_tready.value):
                ready_cycle = env.edge_index()
        if not all(record.start_cycle is None or record.start_cycle >= ready_cycle for record in first):
            env.error("a held frame was taken before mac_rx_tready rose")
        for record in first:
            end = await env.accepted(record)
            env.log.info("port %d: frame held through the clear accepted %d cycles after tready rose", record.port,
                         end - ready_cycle)
            if end - ready_cycle > env.driver.beats(record):
                env.error(f"port {record.port}: held frame ends {end - ready_cycle} cycles after tready rose")
            if getattr(record, "accept_cycle", None) is None:
                env.error(f"port {record.port}: the held frame did not load the timer model")
        await env.wait_init()
        await env.bring_up(reset=False)
        for port in range(env.num_ports):
            env.queue(port, pfc_frame([time_for(env, 800)] * PRIOS, enables=0x40))
            env.queue(port, pfc_frame([0] * PRIOS, enables=0x40))
            env.queue(port, pfc_frame([7] * PRIOS, enables=0x10))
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


def offer_in_stop(env, record):
    """Puts a frame on the port's MAC with the clock stopped, so that its tvalid is high before the next edge."""
    stream = env.driver.ports[record.port]
    record.beat_cycles = []
    stream.frame, stream.beat, stream.valid = record, 0, True
    stream.sent.append(record)
    env.driver._drive()


async def wake(env, channel, port, prio, limit):
    """The controller starts the clock and raises qreqn between two edges; returns the edges from the first edge with
    qreqn high to tx_pause of (port, prio) high, or None when it stays low for limit edges."""
    dut = env.dut
    await Timer(30, "ns")
    env.clock.start()
    await ClockCycles(dut.clk, 3)
    await Timer(channel.rng.randint(300, 2700), "ps")
    dut.qreqn.value = 1
    await RisingEdge(dut.clk)
    first_edge = env.edge_index()
    paused_after = accepted_after = None
    for edge in range(0, limit):
        if edge:
            await RisingEdge(dut.clk)
        await Timer(SETTLE_PS, "ps")
        if accepted_after is None and int(dut.qacceptn.value):
            accepted_after = edge
        if paused_after is None and int(dut.tx_pause.value) >> (8 * port + prio) & 1:
            paused_after = edge
            break
    env.port_up = True
    env.log.info("qreqn high at edge %d: qacceptn rose %s and tx_pause %s edges later", first_edge, accepted_after,
                 paused_after)
    if accepted_after is None or accepted_after > 2:
        env.error(f"qacceptn rose {accepted_after} edges after the first edge with qreqn high")
    return paused_after


@cocotb.test()
async def qchannel_with_pause_timers(dut):
    """Stops denied while a timer runs, with and without PFC_RX_EN, then accepted; a frame during the stop wakes it."""
    env = SysEnv(dut, seed=934)
    channel = Channel(env)
    port = env.num_ports - 1

    async def body():
        await env.bring_up()
        await enable_all(env)

        # a running timer denies a stop, and qactive is high through it
        time = time_for(env, 3000)
        await env.accepted(env.queue(port, pfc_frame([time] * PRIOS, enables=1 << 2)))
        await ClockCycles(dut.clk, 40)
        if not int(dut.qactive.value):
            env.error("qactive low while a pause timer runs")
        await request_denied(env, channel, "pause running")
        await env.rx.wait_idle()

        # the same with PFC_RX_EN clear, so that tx_pause stays low
        await env.rx.write_enable(port, 0)
        await env.accepted(env.queue(port, pfc_frame([time] * PRIOS, enables=1 << 2)))
        await ClockCycles(dut.clk, 40)
        if await check_tx_pause(env, "timer running, reception disabled"):
            env.error(f"tx_pause 0x{int(dut.tx_pause.value):x} with PFC_RX_EN clear")
        await request_denied(env, channel, "timer running, reception disabled")
        await env.rx.wait_idle()
        if not env.qactive.checked:
            env.error("qactive was not checked in any cycle with a timer running")

        # no timer runs: a stop is accepted with reception enabled
        await env.rx.write_enable(port, 0xFF)
        await env.drain()
        if not await quiet_stop(env, channel, "timers idle"):
            await env.end()
            return

        # a PFC frame offered with the clock stopped raises qactive from its tvalid
        record = wire_record(pfc_frame([time_for(env, 2000)] * PRIOS, enables=1 << 6), port)
        offer_in_stop(env, record)
        await check_qactive(env, "mac_rx_tvalid of a PFC frame")
        paused_after = await wake(env, channel, port, 6, 40)
        if paused_after is None or paused_after > WAKE_BOUND:
            env.error(f"tx_pause of the frame offered in the stop rose {paused_after} edges after the first edge with "
                      f"qreqn high, bound {WAKE_BOUND}")
        await env.accepted(record)
        if getattr(record, "accept_cycle", None) is None:
            env.error("the frame offered in the stop did not load the timer model")
        await env.end()

    await watchdog(body(), 400000)


@cocotb.test()
async def same_cycle_on_every_port(dut):
    """Frames whose last beats are accepted in the same cycle on every port, back to back at the beat rate."""
    env = SysEnv(dut, seed=935)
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
                    enables, times = 0xFF, [time_for(env, 1500 + 200 * port + 50 * prio) for prio in range(PRIOS)]
                else:
                    enables = rng.randint(0, 0xFFFF)
                    times = [rng.choice((0, 1, short, rng.randint(0, 0xFFFF) & 0x3FF)) for _ in range(PRIOS)]
                records[port].append(env.queue(port, pfc_frame(times, enables=enables)))
        await env.mac_idle()
        for index in range(count):
            ends = {records[port][index].end_cycle for port in range(env.num_ports)}
            if len(ends) != 1:
                env.error(f"frame {index} ends in cycles {sorted(ends)} on the ports, one cycle expected")
        gaps = [later.end_cycle - earlier.end_cycle for earlier, later in zip(records[0], records[0][1:])]
        if any(gap != env.driver.beats(records[0][0]) for gap in gaps):
            env.error(f"frames not back to back: gaps {gaps}")
        loaded = [port for port, _accept, _control in env.rx.acted]
        for port in range(env.num_ports):
            if loaded.count(port) != count:
                env.error(f"port {port}: {loaded.count(port)} frames loaded the timer model, {count} sent")

        # after the burst every priority holds the long time of the last frame
        await ClockCycles(dut.clk, 40)
        for port in range(env.num_ports):
            value = await read_pause(env, port, "after the burst")
            if value != 0xFF:
                env.error(f"port {port}: PFC_RX_PAUSE 0x{value:02x} after the burst, 0xff expected")
        await env.end()

    await watchdog(body(), 400000)


async def enable_meets_frame(env, port, prio, offset, setting):
    """A PFC_RX_EN write started offset cycles from the expected last-beat cycle of a frame of one priority."""
    rx = env.rx
    time = time_for(env, 600, port)
    other = 0xFF & ~(1 << prio)
    await rx.write_enable(port, other if setting else 0xFF)
    await ClockCycles(env.dut.clk, 20)
    start = env.edge_index() + 30
    record = env.queue(port, pfc_frame([time] * PRIOS, enables=1 << prio), not_before=start)
    expected_end = start + env.driver.beats(record)
    await env.until(expected_end + offset)
    write_start = env.edge_index() + 1
    bvalid = await rx.write_enable(port, 0xFF if setting else other)
    end = await env.accepted(record)
    if end != expected_end:
        env.log.info("frame ended at %d, %d expected", end, expected_end)
    if not setting:
        # the load took place: enabling again pauses the priority for the rest of its time
        await env.until(end + int(time * rx.quantum(port)) // 2)
        await rx.write_enable(port, 0xFF)
    await rx.wait_idle(port)
    return write_start - end, bvalid - end


@cocotb.test()
async def enable_write_meets_frame(dut):
    """A PFC_RX_EN write whose effect lands around the cycle a frame is acted on, setting and clearing the bit."""
    env = SysEnv(dut, seed=936)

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


# design review row P8
@cocotb.test()
async def qchannel_frame_behind_data(dut):
    """A PFC frame queued behind a data frame at the MAC through a stop, the beats back to back after the wake: the
    pause within its bounds from its own last beat, and on tx_pause within the stated wake bound plus the data
    frame's beats."""
    env = SysEnv(dut, seed=937)
    channel = Channel(env)
    port = 0 if env.num_ports == 1 else 1
    prio = 5

    async def body():
        await env.bring_up()
        await enable_all(env)
        table = []
        for index, length in enumerate((64, 300, 1500)):
            await env.rx.wait_idle()
            await env.drain()
            if not await quiet_stop(env, channel, f"data of {length} bytes ahead"):
                break
            wire = packets.with_fcs(packets.roce_sized(QPNS[port % len(QPNS)], length, psn=400 + index))
            data = wire_record(wire, port)
            # no wire time is left to wait, as with a MAC that held both frames through the stop
            env.driver.ports[port].wire_free = None
            offer_in_stop(env, data)
            record = env.queue(port, pfc_frame({prio: time_for(env, 1500, port)}, enables=1 << prio))
            await check_qactive(env, "mac_rx_tvalid of a data frame")

            # The stated bound is for a PFC frame that the MAC offers first. Every beat of the frame ahead of it,
            # taken a cycle each, moves its last beat one cycle later.
            bound = WAKE_BOUND + env.driver.beats(data)
            paused_after = await wake(env, channel, port, prio, bound + 40)
            accept = await env.accepted(record)
            if getattr(record, "accept_cycle", None) is None:
                env.error(f"{length} bytes ahead: the PFC frame did not load the timer model")
            if data.end_cycle is None or data.end_cycle >= record.start_cycle:
                env.error(f"{length} bytes ahead: the data frame did not end before the PFC frame started")
            elif record.start_cycle != data.end_cycle + 1:
                env.error(f"{length} bytes ahead: the PFC frame started {record.start_cycle - data.end_cycle} cycles "
                          f"after the data frame ended, not back to back")
            if not data.outcome.forwarded:
                env.error(f"{length} bytes ahead: the model drops the data frame ({data.outcome.reason})")
            table.append((length, env.driver.beats(data), paused_after, bound, accept - data.start_cycle))
            if paused_after is None or paused_after > bound:
                env.error(f"{length} bytes ahead: tx_pause rose {paused_after} edges after the first edge with qreqn "
                          f"high, bound {bound}")
        env.log.info("data bytes, its beats, edges from qreqn to tx_pause, bound, PFC last beat from data first beat: "
                     "%s", table)
        await env.end()

    await watchdog(body(), 400000)


class QactiveFalls:
    """Cycles from which qactive reads low after having been high, sampled just after every edge."""

    def __init__(self, env):
        self.env = env
        self.falls = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        previous = 1
        while True:
            await RisingEdge(dut.clk)
            await Timer(SETTLE_PS, "ps")
            value = int(dut.qactive.value)
            if previous and not value:
                self.falls.append(self.env.edge_index() + 1)
            previous = value

    def last_after(self, cycle):
        later = [fall for fall in self.falls if fall > cycle]
        return later[-1] if later else None


async def request_at(env, channel, edge, label):
    """A stop request whose qreqn falls between edges edge - 2 and edge - 1, so that the block answers at edge or
    edge + 1, then withdrawn. Returns the answer's edge and whether the stop was accepted."""
    wait = edge - 3 - env.edge_index()
    if wait > 0:
        await ClockCycles(env.dut.clk, wait)
    env.port_up = False
    accept, deny = await channel.drive(0, label)
    answer = env.edge_index()
    if (accept, deny) not in ((0, 0), (1, 1)):
        env.error(f"{label}: qacceptn {accept} and qdeny {deny} answer a stop request")
    await channel.end_request(f"{label}, withdrawn")
    return answer, accept == 0


def judge(env, label, answer, accepted, must_deny, may_deny, table):
    """A stop answered at edge answer: denied where must_deny holds it, accepted outside may_deny (both ranges of
    edges), and either in between."""
    table.append((label, "accept" if accepted else "deny"))
    if answer in must_deny and accepted:
        env.error(f"{label}: stop accepted at edge {answer}, a deny is required at edges {must_deny.start} to "
                  f"{must_deny.stop - 1}")
    if answer not in may_deny and not accepted:
        env.error(f"{label}: stop denied at edge {answer}, which is outside the edges {may_deny.start} to "
                  f"{may_deny.stop - 1} that allow a deny")


# design review row P10
@cocotb.test()
async def qchannel_stop_denials(dut):
    """Stop requests swept over the cycles around the end of the last pause timer and around a pause event with
    every time 0: denied while the timer runs or the frame is on the MAC, accepted a few cycles after either, and
    either answer in the cycles that the specification leaves open."""
    env = SysEnv(dut, seed=938)
    channel = Channel(env)
    falls = QactiveFalls(env)
    port = env.num_ports - 1
    prio = 4
    # one cycle either side for where the answer edge samples the state
    slack = 1

    async def body():
        await env.bring_up()
        await enable_all(env)
        await env.drain()
        time = time_for(env, 40, port)
        frame_beats = env.driver.beats(wire_record(pfc_frame({}), port))

        # the last timer stopping, aimed from the fall of qactive in the first round
        table = []
        fall_delay = None
        # two passes, because the answer edge and the quantum's phase each move a round by a cycle
        for offset in [None] + list(range(-5, 7)) * 2:
            record = env.queue(port, pfc_frame({prio: time}, enables=1 << prio), not_before=env.edge_index() + 20)
            accept = await env.accepted(record)
            if offset is None:
                await env.rx.wait_idle(port)
                fall = falls.last_after(accept)
                if fall is None:
                    env.error("qactive did not fall after a pause timer ran out")
                    return
                fall_delay = fall - accept
                continue
            answer, accepted = await request_at(env, channel, accept + fall_delay + offset, "timer stop")
            await env.rx.wait_idle(port)
            fall = falls.last_after(accept)
            judge(env, f"timer stop {answer - fall:+d}", answer, accepted, range(accept, fall - slack),
                  range(accept, fall + 2 + slack), table)
        env.log.info("requests answered at edges from the first cycle with qactive low (fall at A + %d): %s",
                     fall_delay, table)

        # a pause event with every time 0, aimed from its last beat
        table = []
        accept_delay = frame_beats
        for offset in [None] + list(range(-2, 14)):
            start = env.edge_index() + 30
            record = env.queue(port, pfc_frame([0] * PRIOS, enables=0xFF), not_before=start)
            if offset is None:
                accept_delay = await env.accepted(record) - start
                await ClockCycles(dut.clk, 40)
                continue
            answer, accepted = await request_at(env, channel, start + accept_delay + offset, "zero event")
            accept = await env.accepted(record)
            await ClockCycles(dut.clk, 20)
            # the frame is on the MAC from its first beat's cycle to its last, and then on its way to the timers
            first = record.start_cycle
            judge(env, f"zero event {answer - accept:+d}", answer, accepted, range(first + slack, accept + 1),
                  range(first - slack, accept + SETTLE + 1 + slack), table)
            if any(cycle > start for rises in env.nic.rises[port] for cycle in rises):
                env.error(f"zero event {answer - accept:+d}: tx_pause rose for a pause event with every time 0")
        env.log.info("requests answered at edges from the last beat of a frame with every time 0: %s", table)
        await env.end()

    await watchdog(body(), 200000)
