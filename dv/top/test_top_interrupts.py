import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv, check_interrupt
from kpenv import packets, regs, watchdog
from kprx import pfc_frame
from test_top_pfc_rx_sys import SysEnv, enable_all, time_for

QPNS = (0x000A01, 0x000A02, 0x010A03, 0x000A04)
FILLER_PRIO = 7
LOSSLESS_PRIO = 1
TICK = 333
INT_PFC_RX_STUCK = 6


def lossless_frame(qpn, length, psn):
    return packets.roce_sized(qpn, length, psn=psn, tags=((packets.TPID_CTAG, LOSSLESS_PRIO, 10),))


async def filled_output_stage(env, **config):
    """Host stalled behind a strict-priority filler, so no other queue is read."""
    port_regs = {regs.P_CFG: (1 << (8 + LOSSLESS_PRIO)) | (FILLER_PRIO << 1)}
    port_regs.update(config.pop("port_regs", {}))
    global_regs = {regs.STRICT_MASK: 1 << FILLER_PRIO}
    global_regs.update(config.pop("global_regs", {}))
    queue_regs = config.pop("queue_regs", {})
    for port in range(env.num_ports):
        queue_regs[(port, FILLER_PRIO, regs.Q_FLOOR)] = 400
    env.lossless = True
    await env.bring_up(qpns=QPNS[:env.num_ports], port_regs=port_regs, global_regs=global_regs,
                       queue_regs=queue_regs, **config)
    env.host.pause = True
    env.credit_hold = True
    env.queue_frame(packets.udp_sized(9000, seed=5), 0)
    await env.wait_idle()
    await ClockCycles(env.dut.clk, 100)


@cocotb.test()
async def lossless_drop_and_credit_underflow(dut):
    """LOSSLESS_DROP from a lossless queue with no headroom, CR_UNDERFLOW from an oversized return."""
    env = PortsEnv(dut, seed=571)

    async def body():
        await filled_output_stage(env, shared_pool=40, floor=0)
        records = []
        for psn in range(16 // env.num_ports):
            for port in range(env.num_ports):
                records.append(env.queue_frame(lossless_frame(QPNS[port], 600, psn), port))
        await env.wait_idle()
        await ClockCycles(dut.clk, 100)
        drops = sum(not record.outcome.admitted for record in records)
        env.log.info("%d lossless frames dropped in the model", drops)
        if not drops or not env.model.int_status >> regs.INT_LOSSLESS_DROP & 1:
            env.error("the model drops no lossless frame")
        await check_interrupt(env, regs.INT_LOSSLESS_DROP, "LOSSLESS_DROP")
        env.model.int_status = 0

        await env.send_credit(QPNS[0], 1, 5000)
        await ClockCycles(dut.clk, 20)
        await check_interrupt(env, regs.INT_CR_UNDERFLOW, "CR_UNDERFLOW")
        env.model.int_status = 0
        await env.finish_ports(qpns=QPNS[:env.num_ports], expect_pfc=True)

    await watchdog(body(), 1000000)


@cocotb.test()
async def storm_watchdog_and_pfc_content(dut):
    """A lossless queue held in XOFF with no reads enters drop mode; PFC frames carry each port's MAC and quanta."""
    env = PortsEnv(dut, seed=572)
    ports = env.num_ports
    watchdog_us = 5

    def mac(port):
        return 0x02A0B0C0D000 + 0x11 * port

    async def body():
        queue_regs = {}
        for port in range(ports):
            queue_regs[(port, LOSSLESS_PRIO, regs.Q_XOFF)] = 20
            queue_regs[(port, LOSSLESS_PRIO, regs.Q_XON)] = 5
        port_regs = {
            regs.P_MAC_LO: lambda port: mac(port) & 0xFFFFFFFF,
            regs.P_MAC_HI: lambda port: mac(port) >> 32,
            regs.P_PAUSE_QUANTA: lambda port: 0x1230 + port,
        }
        await filled_output_stage(env, queue_regs=queue_regs, port_regs=port_regs, floor=0,
                                  global_regs={regs.WATCHDOG_TIME: watchdog_us})
        for psn in range(3):
            for port in range(ports):
                env.queue_frame(lossless_frame(QPNS[port], 700, psn), port)
        await env.wait_idle()
        xoff_cycle = env.cycle
        if not all(env.model.queues[8 * port + LOSSLESS_PRIO].xoff for port in range(ports)):
            env.error("the model puts no queue in XOFF")

        # drop mode after the watchdog time with no cell read
        for _ in range(100):
            await ClockCycles(dut.clk, TICK)
            if await env.read64(regs.global_stat("STORM")) >= ports:
                break
        storm_cycle = env.cycle
        env.log.info("STORM after %d cycles in XOFF", storm_cycle - xoff_cycle)
        if storm_cycle - xoff_cycle > (watchdog_us + 3) * TICK:
            env.error(f"drop mode {storm_cycle - xoff_cycle} cycles after XOFF, watchdog of {watchdog_us} us")
        env.model.global_stats["STORM"] += ports
        env.model.int_status |= 1 << regs.INT_STORM
        for port in range(ports):
            queue = env.model.queues[8 * port + LOSSLESS_PRIO]
            queue.drop_mode = True
            queue.xoff = False
        for psn in range(10, 12):
            for port in range(ports):
                env.queue_frame(lossless_frame(QPNS[port], 300, psn), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)
        await check_interrupt(env, regs.INT_STORM, "STORM")
        env.model.int_status = 0

        # PFC frames: XOFF with the port's quanta, then XON when drop mode starts
        for port in range(ports):
            frames = [frame for _, frame in env.port_pfc[port]]
            kinds = [(frame["enables"], frame["times"][LOSSLESS_PRIO]) for frame in frames]
            want = [(1 << LOSSLESS_PRIO, 0x1230 + port), (1 << LOSSLESS_PRIO, 0)]
            if kinds != want:
                env.error(f"port {port}: PFC frames (enables, time) {kinds}, expected {want}")
            source = ":".join(f"{(mac(port) >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))
            for frame in frames:
                other_times = [time for prio, time in enumerate(frame["times"]) if prio != LOSSLESS_PRIO]
                if (frame["dst"] != "01:80:c2:00:00:01" or frame["src"] != source or frame["type"] != 0x8808 or
                        frame["opcode"] != 0x0101 or any(other_times) or any(frame["tail"])):
                    env.error(f"port {port}: PFC frame {frame}, source {source} expected")
        for port in range(ports):
            env.model.port_stats[port]["PFC_XOFF_FRAMES"] += 1
            env.model.port_stats[port]["PFC_XON_FRAMES"] += 1

        # drop mode ends when the queue is empty
        env.host.pause = False
        env.credit_hold = False
        await env.drain()
        for port in range(ports):
            env.model.queues[8 * port + LOSSLESS_PRIO].drop_mode = False
        for psn in range(20, 23):
            for port in range(ports):
                env.queue_frame(lossless_frame(QPNS[port], 300, psn), port)
        await env.finish_ports(qpns=QPNS[:ports], expect_pfc=True)
        for port in range(ports):
            if env.model.drop_stats[8 * port + LOSSLESS_PRIO]["DROPMODE"] != 2:
                env.error(f"port {port}: the model drops {env.model.drop_stats[8 * port + 1]['DROPMODE']} "
                          "frames in drop mode, 2 sent")
        env.check()

    await watchdog(body(), 1000000)


@cocotb.test()
async def pfc_refresh_xon_and_headroom(dut):
    """Charges into headroom put a lossless queue in XOFF, refreshed every REFRESH cycles, and XON follows the drain."""
    env = PortsEnv(dut, seed=574)
    ports = env.num_ports
    refresh = 2000

    async def body():
        queue_regs = {}
        for port in range(ports):
            queue_regs[(port, LOSSLESS_PRIO, regs.Q_XON)] = 10
        port_regs = {regs.P_HEADROOM: 200, regs.P_REFRESH: refresh}
        await filled_output_stage(env, queue_regs=queue_regs, port_regs=port_regs, floor=0, shared_pool=30)
        for psn in range(5):
            for port in range(ports):
                env.queue_frame(lossless_frame(QPNS[port], 700, psn), port)
        await env.wait_idle()
        for port in range(ports):
            queue = env.model.queues[8 * port + LOSSLESS_PRIO]
            if not queue.xoff or not queue.hdrm_used:
                env.error(f"port {port}: the model has no headroom charge or XOFF ({queue})")
        await ClockCycles(dut.clk, 5 * refresh + 300)

        env.host.pause = False
        env.credit_hold = False
        await env.drain()
        await ClockCycles(dut.clk, 500)
        for port in range(ports):
            frames = env.port_pfc[port]
            kinds = ["xoff" if frame["enables"] & frame["times"][LOSSLESS_PRIO] and frame["times"][LOSSLESS_PRIO]
                     else "xon" for _, frame in frames]
            env.log.info("port %d: PFC frames %s at cycles %s", port, kinds, [cycle for cycle, _ in frames])
            if not kinds or kinds[-1] != "xon" or kinds.count("xon") != 1:
                env.error(f"port {port}: PFC frames {kinds}, XOFF frames then one XON expected")
            starts = [cycle for (cycle, _), kind in zip(frames, kinds) if kind == "xoff"]
            spacing = [later - earlier for earlier, later in zip(starts, starts[1:])]
            if len(starts) < 5 or any(not refresh <= gap <= refresh + 100 for gap in spacing):
                env.error(f"port {port}: XOFF frames {len(starts)} apart by {spacing}, REFRESH of {refresh}")
            for _, frame in frames:
                if frame["enables"] != 1 << LOSSLESS_PRIO:
                    env.error(f"port {port}: PFC class-enable vector 0x{frame['enables']:02x}")
            env.model.port_stats[port]["PFC_XOFF_FRAMES"] += kinds.count("xoff")
            env.model.port_stats[port]["PFC_XON_FRAMES"] += kinds.count("xon")
        await env.finish_ports(qpns=QPNS[:ports], expect_pfc=True)

    await watchdog(body(), 1000000)


@cocotb.test()
async def pfc_rx_stuck(dut):
    """A received pause held past PFC_RX_LIMIT sets PFC_RX_STUCK within its bounds and raises the cause once."""
    env = SysEnv(dut, seed=575)
    ports = env.num_ports
    tick_div = 20
    limit = 10
    prio = 2
    earliest = limit * tick_div
    latest = (limit + 2) * tick_div + 8

    async def stuck_reads(port, rise, until):
        """PFC_RX_STUCK read back to back, judged against the bounds from the cycle tx_pause rose."""
        addr = regs.port_reg(port, regs.P_PFC_RX_STUCK)
        while env.cycle < until:
            issued = env.cycle
            value = await env.read(addr)
            done = env.cycle
            if done < rise + earliest and value:
                env.error(f"port {port}: PFC_RX_STUCK 0x{value:02x} read by cycle {done - rise} of the pause, "
                          f"earliest {earliest}")
            if issued > rise + latest and value != 1 << prio:
                env.error(f"port {port}: PFC_RX_STUCK 0x{value:02x} read from cycle {issued - rise} of the pause, "
                          f"latest {latest}")

    async def pause(port, cycles):
        record = env.queue(port, pfc_frame([time_for(env, cycles, port)] * 8, enables=1 << prio))
        await env.accepted(record)
        bit = 8 * port + prio
        while not int(dut.tx_pause.value) >> bit & 1:
            await RisingEdge(dut.clk)
        return env.cycle

    async def timers_out(port=None):
        await env.rx.wait_idle(port)
        await ClockCycles(dut.clk, 4)

    async def body():
        await env.bring_up()
        await env.write(regs.TICK_DIV, tick_div)
        for port in range(ports):
            await env.write(regs.port_reg(port, regs.P_PFC_RX_LIMIT), limit)
        await enable_all(env)

        for port in range(ports):
            rise = await pause(port, 1500)
            await stuck_reads(port, rise, rise + latest + 40)
            await check_interrupt(env, INT_PFC_RX_STUCK, "PFC_RX_STUCK")

            # cleared during the pause, the bit stays clear until the priority is released and stuck again
            await env.write(regs.port_reg(port, regs.P_PFC_RX_STUCK), 1 << prio)
            await ClockCycles(dut.clk, 2 * latest)
            value = await env.read(regs.port_reg(port, regs.P_PFC_RX_STUCK))
            status = await env.read(regs.INT_STATUS)
            if value or status >> INT_PFC_RX_STUCK & 1:
                env.error(f"port {port}: PFC_RX_STUCK 0x{value:02x}, INT_STATUS 0x{status:02x} after the bit was "
                          f"cleared in the same pause")
            await timers_out(port)
            rise = await pause(port, 800)
            await stuck_reads(port, rise, rise + latest + 40)
            await timers_out(port)
            await env.write(regs.port_reg(port, regs.P_PFC_RX_STUCK), 1 << prio)
            await env.write(regs.INT_STATUS, 1 << INT_PFC_RX_STUCK)

        # a limit of 0 turns the watch off
        for port in range(ports):
            await env.write(regs.port_reg(port, regs.P_PFC_RX_LIMIT), 0)
            await pause(port, 800)
        await timers_out()
        for port in range(ports):
            value = await env.read(regs.port_reg(port, regs.P_PFC_RX_STUCK))
            if value:
                env.error(f"port {port}: PFC_RX_STUCK 0x{value:02x} with PFC_RX_LIMIT of 0")
        status = await env.read(regs.INT_STATUS)
        if status:
            env.error(f"INT_STATUS 0x{status:02x} after pauses with the watch off")
        await env.end()

    await watchdog(body(), 600000)
