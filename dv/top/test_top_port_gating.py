import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import CheckError, regs, watchdog
from kppower import LINE_GBPS, QPNS, FrameMaker, PacedSource, PowerEnv

# cycles after a port's last beat before its receive state must be gated
RX_SETTLE = 32
PHASE_CYCLES = 3000
PAUSE_PORT = 1
PAUSE_PRIO = 0
MAC_ADDRESS = 0x02AABBCCDD01
XOFF_CELLS = 200
XON_CELLS = 100
REFRESH_CYCLES = 2000
WATCHDOG_US = 20
GRANT_DELAY = 40


class GatingEnv(PowerEnv):
    """Four ports, with the time of each port's last beat."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        if self.num_ports != 4:
            raise CheckError("the per-port clock enables are a KP4 feature")
        self.last_beat = [0] * self.num_ports
        self.pfc_grant_delay = GRANT_DELAY
        self.driver.beat_listeners.append(self._beat)

    def _beat(self, port, record, beat):
        self.last_beat[port] = self.cycle


class RxGateCheck:
    """Counts the cycles in which an idle port's receive clock is on."""

    def __init__(self, env):
        self.env = env
        self.port = None
        self.checked = 0
        self.on = 0
        self.first = None

    def watch(self, port):
        self.port = port
        self.checked = self.on = 0
        self.first = None

    def __call__(self):
        env = self.env
        port = self.port
        if port is None:
            return
        if env.cycle - env.last_beat[port] <= RX_SETTLE or env.driver.ports[port].frame is not None:
            return
        if (int(env.dut.mac_rx_tvalid.value) >> port) & 1:
            return
        self.checked += 1
        if (int(env.monitor.port_rx_on.value) >> port) & 1:
            self.on += 1
            if self.first is None:
                self.first = env.cycle

    def report(self, label):
        self.env.log.info("%s: %d idle cycles checked, receive clock on in %d", label, self.checked, self.on)
        if not self.checked:
            self.env.error(f"{label}: no idle cycle was checked")
        if self.on:
            self.env.error(f"{label}: receive clock of port {self.port} on in {self.on} of {self.checked} idle "
                           f"cycles, first at cycle {self.first}")
        self.port = None


@cocotb.test()
async def idle_port_receive_gated(dut):
    """Each port in turn idles, enabled and then disabled, while the other three run at line rate."""
    env = GatingEnv(dut, 731)
    maker = FrameMaker(random.Random(731))
    sources = [PacedSource(env, port, LINE_GBPS[4], maker) for port in range(4)]
    for port, source in enumerate(sources):
        env.driver.set_source(port, source)

    async def body():
        await env.bring_up()
        monitor = env.attach_monitor()
        check = RxGateCheck(env)
        monitor.listeners.append(check)
        for idle in range(4):
            for source in sources:
                source.start()
            sources[idle].stop()
            while env.driver.ports[idle].frame is not None:
                await RisingEdge(dut.clk)

            check.watch(idle)
            await ClockCycles(dut.clk, PHASE_CYCLES)
            check.report(f"port {idle} enabled and idle")

            await env.enable_ports(0xF & ~(1 << idle))
            check.watch(idle)
            await ClockCycles(dut.clk, PHASE_CYCLES)
            check.report(f"port {idle} disabled")
            await env.enable_ports(0xF)
        for source in sources:
            source.stop()
        await env.wait_sources(sources)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 400000)


class PfcClockCheck:
    """Counts the cycles in which the PFC clock of a port is off while it must run."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.paused = False
        self.checked = 0
        self.off = 0
        self.first = None
        self.request_cycles = 0

    def __call__(self):
        env = self.env
        bit = 1 << self.port
        pending = int(env.dut.pfc_req.value) & bit
        if pending:
            self.request_cycles += 1
        if not (self.paused or pending):
            return
        self.checked += 1
        if not int(env.monitor.port_pfc_on.value) & bit:
            self.off += 1
            if self.first is None:
                self.first = (env.cycle, "XOFF or drop mode" if self.paused else "request pending")

    def report(self):
        self.env.log.info("PFC clock of port %d: %d cycles checked (%d with a request pending), off in %d",
                          self.port, self.checked, self.request_cycles, self.off)
        if not self.checked or not self.request_cycles:
            self.env.error("the PFC clock check saw no pause and no pending request")
        if self.off:
            cycle, state = self.first
            self.env.error(f"PFC clock of port {self.port} off in {self.off} of {self.checked} cycles that need it, "
                           f"first at cycle {cycle} with {state}")


@cocotb.test()
async def pfc_clock_through_pause_and_drop_mode(dut):
    """A lossless queue of port 1 pauses its partner, goes to drop mode on the storm watchdog and drains."""
    env = GatingEnv(dut, 732)
    maker = FrameMaker(random.Random(732), qpns=QPNS[:2])
    sources = [PacedSource(env, port, LINE_GBPS[4] * (1.0 if port == PAUSE_PORT else 0.1), maker)
               for port in range(4)]
    for port, source in enumerate(sources):
        env.driver.set_source(port, source)
    queue_index = 8 * PAUSE_PORT + PAUSE_PRIO

    async def body():
        await env.bring_up()
        env.pfc_lossless = True
        await env.write(regs.port_reg(PAUSE_PORT, regs.P_CFG), 1 << (8 + PAUSE_PRIO))
        await env.write(regs.port_reg(PAUSE_PORT, regs.P_MAC_LO), MAC_ADDRESS & 0xFFFFFFFF)
        await env.write(regs.port_reg(PAUSE_PORT, regs.P_MAC_HI), MAC_ADDRESS >> 32)
        await env.write(regs.port_reg(PAUSE_PORT, regs.P_REFRESH), REFRESH_CYCLES)
        await env.write(regs.port_reg(PAUSE_PORT, regs.P_HEADROOM), 1200)
        await env.write(regs.queue_reg(PAUSE_PORT, PAUSE_PRIO, regs.Q_XOFF), XOFF_CELLS)
        await env.write(regs.queue_reg(PAUSE_PORT, PAUSE_PRIO, regs.Q_XON), XON_CELLS)
        await env.write(regs.WATCHDOG_TIME, WATCHDOG_US)
        await env.write(regs.COMMIT, 1)
        monitor = env.attach_monitor()
        check = PfcClockCheck(env, PAUSE_PORT)
        rx_check = RxGateCheck(env)
        monitor.listeners.extend([check, rx_check])
        pfc = env.pfc_by_port[PAUSE_PORT]

        # the partner sends until the first XOFF, then stays silent
        env.host.pause = True
        for source in sources:
            source.start()
        start = env.cycle
        while not pfc and env.cycle - start < 40000:
            await RisingEdge(dut.clk)
        sources[PAUSE_PORT].stop()
        if not pfc:
            raise CheckError("no PFC frame from port 1 with its lossless queue above XOFF")
        xoff_cycle, frame = pfc[0]
        if not (frame["enables"] >> PAUSE_PRIO) & 1 or not frame["times"][PAUSE_PRIO]:
            env.error(f"the first PFC frame of port 1 carries no XOFF for priority {PAUSE_PRIO}: {frame}")
        check.paused = True
        while env.driver.ports[PAUSE_PORT].frame is not None:
            await RisingEdge(dut.clk)
        rx_check.watch(PAUSE_PORT)

        # the storm watchdog ends the pause with an XON and the queue drops from then on
        limit = xoff_cycle + (WATCHDOG_US + 4) * 333
        while env.cycle < limit and not any(not (f["times"][PAUSE_PRIO]) and (f["enables"] >> PAUSE_PRIO) & 1
                                            for _, f in pfc[1:]):
            await ClockCycles(dut.clk, 16)
        xon = [(cycle, f) for cycle, f in pfc[1:] if (f["enables"] >> PAUSE_PRIO) & 1 and not f["times"][PAUSE_PRIO]]
        refreshes = sum(1 for _, f in pfc[1:] if f["times"][PAUSE_PRIO])
        env.log.info("XOFF at cycle %d, %d refresh frames, XON %s", xoff_cycle, refreshes,
                     f"at cycle {xon[0][0]}" if xon else "not seen")
        if not xon:
            env.error(f"no XON within {WATCHDOG_US + 4} microseconds of the XOFF with the storm watchdog at "
                      f"{WATCHDOG_US}")
        else:
            if xon[0][0] - xoff_cycle < (WATCHDOG_US - 1) * 333:
                env.error(f"XON {xon[0][0] - xoff_cycle} cycles after the XOFF, before the storm watchdog of "
                          f"{WATCHDOG_US} microseconds")
            env.model.storm(PAUSE_PORT, PAUSE_PRIO)
        await ClockCycles(dut.clk, 3000)
        rx_check.report("port 1 silent while paused and in drop mode")

        # the host drains, which ends drop mode at zero occupancy
        check.paused = False
        for source in sources:
            source.stop()
        await env.wait_sources(sources)
        await env.drain()
        if env.model.queues[queue_index].drop_mode:
            env.error("the model keeps the queue in drop mode after the drain")
        storm = await env.read64(regs.global_stat("STORM"))
        if storm != 1:
            env.error(f"STORM {storm}, one storm expected")
        check.report()

        env.count_pfc_frames()
        await env.finish(qpns=QPNS)

    await watchdog(body(), 400000)
