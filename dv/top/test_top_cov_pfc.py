import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpcov import TICK, CovEnv, block_output, check_interrupt, pfc_kinds, release_output
from kpenv import packets, regs, watchdog

QPN = 0x000F01
REFRESH = 600
WATCHDOG_US = 3
XOFF = 20
XON = 5


def quanta(prio):
    return 0x0101 * (prio + 1)


def classify(env, frames, prio):
    """Each frame as xoff or xon; a frame of any other form is an error."""
    kinds = []
    for frame in frames:
        others = [time for index, time in enumerate(frame["times"]) if index != prio]
        if frame["enables"] != 1 << prio or any(others) or any(frame["tail"]) or frame["opcode"] != 0x0101:
            env.error(f"priority {prio}: PFC frame {frame}")
        time = frame["times"][prio]
        if time == quanta(prio):
            kinds.append("xoff")
        elif time == 0:
            kinds.append("xon")
        else:
            env.error(f"priority {prio}: pause time 0x{time:04x}, 0x{quanta(prio):04x} or 0 expected")
            kinds.append("other")
    return kinds


async def pause_queue(env, prio, psn):
    await block_output(env)
    for index in range(3):
        await env.send(packets.roce_sized(QPN, 700, psn=psn + index, tags=((packets.TPID_CTAG, prio, 10),)))
    await env.wait_mac()
    if not env.model.queues[env.qid(prio)].xoff:
        env.error(f"port {env.port} priority {prio}: the model has the queue out of XOFF")


async def refresh_and_resume(env, prio, psn):
    """XOFF at the crossing, refreshed every REFRESH cycles, XON once the host drains the queue."""
    start = len(env.pfc_frames)
    await pause_queue(env, prio, psn)
    await ClockCycles(env.dut.clk, 3 * REFRESH + 200)
    await release_output(env)
    await ClockCycles(env.dut.clk, 300)
    kinds = classify(env, env.pfc_frames[start:], prio)
    cycles = env.pfc_cycles[start:]
    env.log.info("priority %d: PFC frames %s at cycles %s", prio, kinds, cycles)
    xoff_cycles = [cycle for cycle, kind in zip(cycles, kinds) if kind == "xoff"]
    spacing = [later - earlier for earlier, later in zip(xoff_cycles, xoff_cycles[1:])]
    if len(xoff_cycles) < 4 or kinds[-1:] != ["xon"] or kinds.count("xon") != 1:
        env.error(f"priority {prio}: PFC frames {kinds}, four or more XOFF then one XON expected")
    if any(not REFRESH <= gap <= REFRESH + 100 for gap in spacing):
        env.error(f"priority {prio}: XOFF frames apart by {spacing}, REFRESH of {REFRESH}")
    env.count_pfc(kinds)


async def storm_and_exit(env, prio, psn):
    """No cell read for WATCHDOG_TIME: drop mode with an XON, drops, then the exit at zero occupancy."""
    dut = env.dut
    start = len(env.pfc_frames)
    storms = env.model.global_stats["STORM"]
    await env.write(regs.WATCHDOG_TIME, WATCHDOG_US)
    await pause_queue(env, prio, psn)
    xoff_cycle = env.cycle
    for _ in range(4 * WATCHDOG_US):
        await ClockCycles(dut.clk, TICK)
        if await env.read64(regs.global_stat("STORM")) > storms:
            break
    waited = env.cycle - xoff_cycle
    if waited > (WATCHDOG_US + 3) * TICK:
        env.error(f"priority {prio}: no drop mode {waited} cycles after XOFF, watchdog of {WATCHDOG_US} us")
    env.model.storm(env.port, prio)
    for index in range(2):
        record = await env.send(packets.roce_sized(QPN, 300, psn=psn + 10 + index,
                                                   tags=((packets.TPID_CTAG, prio, 10),)))
    await env.wait_mac()
    await ClockCycles(dut.clk, 200)
    if record.outcome.reason != "DROPMODE":
        env.error(f"priority {prio}: the model gives {record.outcome.reason} in drop mode")
    await check_interrupt(env, regs.INT_STORM, "STORM")
    await env.write(regs.WATCHDOG_TIME, 0)

    # drop mode ends once the host has read the queue empty
    await release_output(env)
    if env.model.queues[env.qid(prio)].drop_mode:
        env.error(f"priority {prio}: the model keeps drop mode with the queue empty")
    await env.send(packets.roce_sized(QPN, 300, psn=psn + 20, tags=((packets.TPID_CTAG, prio, 10),)))
    await env.wait_pending(0)
    await ClockCycles(dut.clk, 300)
    kinds = classify(env, env.pfc_frames[start:], prio)
    env.log.info("priority %d: storm PFC frames %s", prio, kinds)
    if not kinds or kinds[0] != "xoff" or kinds[-1] != "xon" or kinds.count("xon") != 1:
        env.error(f"priority {prio}: PFC frames {kinds} around the storm, XOFF then one XON expected")
    env.count_pfc(kinds)


@cocotb.test()
async def every_priority_pause_and_storm(dut):
    """XOFF, refresh and XON, then storm entry and exit, on each of the eight priorities in turn."""
    env = CovEnv(dut, seed=821)
    env.spread()
    cocotb.start_soon(env.watch_pfc())

    async def body():
        queue_regs = {}
        for prio in range(8):
            queue_regs[(prio, regs.Q_XOFF)] = XOFF
            queue_regs[(prio, regs.Q_XON)] = XON
        await env.bring_up(qpns=(QPN,), shared_pool=3000, queue_regs=queue_regs,
                           port_regs={regs.P_REFRESH: REFRESH})
        for prio in range(8):
            env.use_port(prio)
            filler_prio = 6 if prio == 7 else 7
            await env.write(env.port_reg(regs.P_CFG), (1 << (8 + prio)) | (filler_prio << 1))
            await env.write(env.port_reg(regs.P_PAUSE_QUANTA), quanta(prio))
            await env.write(regs.STRICT_MASK, 1 << filler_prio)
            await refresh_and_resume(env, prio, 100 * prio)
            await storm_and_exit(env, prio, 100 * prio + 50)
            drops = env.model.drop_stats[env.qid(prio)]["DROPMODE"]
            if drops != 2:
                env.error(f"port {env.port} priority {prio}: the model drops {drops} in drop mode")
            env.check()
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 2000000)


@cocotb.test()
async def zero_pause_quanta(dut):
    """With PAUSE_QUANTA of 0 an XOFF frame has its enable bit and time 0, and is still counted as XOFF."""
    env = CovEnv(dut, seed=822, port=1)
    cocotb.start_soon(env.watch_pfc())
    prio = 3

    async def body():
        await env.bring_up(qpns=(QPN,), shared_pool=3000,
                           queue_regs={(prio, regs.Q_XOFF): XOFF, (prio, regs.Q_XON): XON},
                           port_regs={regs.P_REFRESH: REFRESH, regs.P_PAUSE_QUANTA: 0,
                                      regs.P_CFG: (1 << (8 + prio)) | (7 << 1)},
                           global_regs={regs.STRICT_MASK: 1 << 7})
        await pause_queue(env, prio, 0)
        await ClockCycles(dut.clk, 2 * REFRESH + 200)
        paused = len(env.pfc_frames)
        xoff_count = await env.read64(regs.port_stat(env.port, "PFC_XOFF_FRAMES"))
        xon_count = await env.read64(regs.port_stat(env.port, "PFC_XON_FRAMES"))
        if paused < 3 or xoff_count != paused or xon_count:
            env.error(f"{paused} PFC frames while paused, counted as {xoff_count} XOFF and {xon_count} XON")
        await release_output(env)
        await ClockCycles(dut.clk, 300)
        for frame in env.pfc_frames:
            if frame["enables"] != 1 << prio or any(frame["times"]) or any(frame["tail"]):
                env.error(f"PFC frame {frame}, enable bit {prio} and no pause time expected")
        if len(env.pfc_frames) != paused + 1:
            env.error(f"{len(env.pfc_frames) - paused} PFC frames after the drain, one XON expected")
        env.port_stats["PFC_XOFF_FRAMES"] += paused
        env.port_stats["PFC_XON_FRAMES"] += len(env.pfc_frames) - paused
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 400000)


async def watch_requests(env, rises):
    """Cycles at which pfc_req of the case's port rises."""
    dut = env.dut
    last = 0
    while True:
        await RisingEdge(dut.clk)
        now = int(dut.pfc_req.value) & env.port_bit
        if now and not last:
            rises.append(env.cycle)
        last = now


@cocotb.test()
async def xon_at_refresh_expiry(dut):
    """One priority leaves XOFF, by losing its CFG.LOSSLESS bit, at cycles around the refresh expiry of another."""
    env = CovEnv(dut, seed=823, port=2)
    cocotb.start_soon(env.watch_pfc())
    rises = []
    cocotb.start_soon(watch_requests(env, rises))
    held, leaving = 2, 5
    pause = 0x0777
    offsets = range(-16, 3)

    def cfg(priorities):
        return sum(1 << (8 + prio) for prio in priorities) | (7 << 1)

    def tagged(prio, length, psn):
        return packets.roce_sized(QPN, length, psn=psn, tags=((packets.TPID_CTAG, prio, 10),))

    async def body():
        await env.bring_up(qpns=(QPN,), shared_pool=3000,
                           queue_regs={(held, regs.Q_XOFF): XOFF, (held, regs.Q_XON): XON,
                                       (leaving, regs.Q_XOFF): XOFF, (leaving, regs.Q_XON): XON},
                           port_regs={regs.P_REFRESH: REFRESH, regs.P_PAUSE_QUANTA: pause,
                                      regs.P_CFG: cfg((held, leaving))},
                           global_regs={regs.STRICT_MASK: 1 << 7})
        await block_output(env)
        for psn in range(3):
            await env.send(tagged(held, 700, psn))
            await env.send(tagged(leaving, 700, 10 + psn))
        await env.wait_mac()

        psn = 100
        trials = []
        for offset in offsets:
            if offset != offsets[0]:
                await env.write(env.port_reg(regs.P_CFG), cfg((held, leaving)))
                await env.send(tagged(leaving, 300, psn))
                psn += 1
                await env.wait_mac()
            if not env.model.queues[env.qid(leaving)].xoff:
                env.error(f"offset {offset}: the model has priority {leaving} out of XOFF")
            await ClockCycles(dut.clk, 2 * REFRESH + 100)
            period = rises[-1] - rises[-2]
            target = rises[-1] + period + offset
            start = len(env.pfc_frames)
            await ClockCycles(dut.clk, target - env.cycle)
            await env.write(env.port_reg(regs.P_CFG), cfg((held,)))
            await ClockCycles(dut.clk, REFRESH + 200)
            frames = env.pfc_frames[start:]
            xon = [frame for frame in frames if frame["enables"] >> leaving & 1 and not frame["times"][leaving]]
            trials.append((offset, period, [cycle - target for cycle in rises if cycle > target - 50]))
            if len(xon) != 1:
                env.error(f"offset {offset}: {len(xon)} frames carry the XON of priority {leaving}, one expected")
        env.log.info("trials (offset, refresh period, request rises after the write): %s", trials)

        # the held priority is paused in every frame, refreshed at least every REFRESH cycles
        paused = len(env.pfc_frames)
        for frame in env.pfc_frames:
            if frame["times"][held] != pause or not frame["enables"] >> held & 1:
                env.error(f"PFC frame {frame} does not pause priority {held}")
        gaps = [later - earlier for earlier, later in zip(env.pfc_cycles, env.pfc_cycles[1:paused])]
        if max(gaps) > REFRESH + 100:
            env.error(f"PFC frames {max(gaps)} cycles apart with priority {held} in XOFF")
        await release_output(env)
        await ClockCycles(dut.clk, 300)
        kinds = pfc_kinds(env.pfc_frames)
        if kinds[paused:] != ["xon"]:
            env.error(f"PFC frames {kinds[paused:]} after the drain, one XON expected")
        env.count_pfc(kinds)
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 800000)


@cocotb.test()
async def request_held_for_grant(dut):
    """A grant with no request is ignored; a crossing while a request waits for its grant rides in that frame."""
    env = CovEnv(dut, seed=824, port=3)
    cocotb.start_soon(env.watch_pfc())
    first, second = 3, 4
    pause = 0x0333

    def tagged(prio, psn):
        return packets.roce_sized(QPN, 700, psn=psn, tags=((packets.TPID_CTAG, prio, 10),))

    async def body():
        queue_regs = {}
        for prio in (first, second):
            queue_regs[(prio, regs.Q_XOFF)] = XOFF
            queue_regs[(prio, regs.Q_XON)] = XON
        await env.bring_up(qpns=(QPN,), shared_pool=3000, queue_regs=queue_regs,
                           port_regs={regs.P_PAUSE_QUANTA: pause,
                                      regs.P_CFG: (1 << (8 + first)) | (1 << (8 + second)) | (7 << 1)},
                           global_regs={regs.STRICT_MASK: 1 << 7})

        # grants with pfc_req low
        for gap in (3, 17, 40):
            await ClockCycles(dut.clk, gap)
            dut.pfc_gnt.value = env.port_bit
            await RisingEdge(dut.clk)
            dut.pfc_gnt.value = 0
        for _ in range(100):
            await RisingEdge(dut.clk)
            if int(dut.pfc_tvalid.value):
                env.error("pfc_tvalid rose after a grant with no request")
                break

        env.pfc_grant_delay = 1500
        await block_output(env)
        for psn in range(3):
            await env.send(tagged(first, psn))
        for psn in range(3):
            await env.send(tagged(second, 10 + psn))
        await env.wait_mac()
        await ClockCycles(dut.clk, 2000)
        if not env.pfc_frames:
            env.error("no PFC frame after two crossings")
        else:
            frame = env.pfc_frames[0]
            want = 1 << first | 1 << second
            if frame["enables"] != want or frame["times"][first] != pause or frame["times"][second] != pause:
                env.error(f"first PFC frame {frame}, both crossings expected in it")
        paused = len(env.pfc_frames)

        env.pfc_grant_delay = 4
        await release_output(env)
        await ClockCycles(dut.clk, 300)
        later = env.pfc_frames[paused:]
        for prio in (first, second):
            if not any(frame["enables"] >> prio & 1 and not frame["times"][prio] for frame in later):
                env.error(f"no XON of priority {prio} after the drain")
        if not later or any(later[-1]["times"]):
            env.error(f"PFC frames after the drain {later}, the last without XOFF expected")
        env.count_pfc(pfc_kinds(env.pfc_frames))
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 400000)


def slow_host(interval):
    """The host takes one beat every interval cycles."""
    while True:
        for _ in range(interval - 1):
            yield True
        yield False


@cocotb.test()
async def storm_only_without_reads(dut):
    """A queue held in XOFF while the host keeps reading from it never enters drop mode; once reads stop it does."""
    env = CovEnv(dut, seed=825, port=0)
    cocotb.start_soon(env.watch_pfc())
    prio = 6
    watchdog_us = 3

    async def body():
        await env.bring_up(qpns=(QPN,), shared_pool=3000,
                           queue_regs={(prio, regs.Q_XOFF): XOFF, (prio, regs.Q_XON): 0},
                           port_regs={regs.P_CFG: (1 << (8 + prio)) | (7 << 1), regs.P_HEADROOM: 1000},
                           global_regs={regs.WATCHDOG_TIME: watchdog_us})
        # the host output holds at most 16 cells, so a beat every 40 cycles forces a read within 640
        env.host.set_pause_generator(slow_host(40))
        env.credit_hold = True
        for psn in range(30):
            await env.send(packets.roce_sized(QPN, 700, psn=psn, tags=((packets.TPID_CTAG, prio, 10),)))
        await env.wait_mac()
        start = env.cycle
        storms = 0
        used = []
        while env.cycle - start < 3 * watchdog_us * TICK and not storms:
            await ClockCycles(dut.clk, 100)
            storms = await env.read64(regs.global_stat("STORM"))
            used.append((env.cycle, await env.read(regs.BUF_USED), await env.read(regs.CHARGED)))
        env.log.info("%d packets delivered while slow; (cycle, BUF_USED, CHARGED) went from %s to %s",
                     env.received, used[0], used[-1])
        if storms or not env.model.queues[env.qid(prio)].xoff:
            env.error(f"STORM {storms} {env.cycle - start} cycles into reads of a beat every 40 cycles, "
                      f"model XOFF {env.model.queues[env.qid(prio)].xoff}")

        # no reads at all
        env.host.clear_pause_generator()
        env.host.pause = True
        start = env.cycle
        for _ in range(4 * watchdog_us):
            await ClockCycles(dut.clk, TICK)
            if await env.read64(regs.global_stat("STORM")):
                break
        if env.cycle - start > (watchdog_us + 3) * TICK:
            env.error(f"no drop mode {env.cycle - start} cycles after the host stopped")
        env.model.storm(env.port, prio)
        await check_interrupt(env, regs.INT_STORM, "STORM")

        # an unknown QP is found before drop mode
        tags = ((packets.TPID_CTAG, prio, 10),)
        unknown = await env.send(packets.roce_sized(QPN + 1, 300, psn=40, tags=tags))
        known = await env.send(packets.roce_sized(QPN, 300, psn=41, tags=tags))
        await env.wait_mac()
        if (unknown.outcome.reason, known.outcome.reason) != ("unknown_qp", "DROPMODE"):
            env.error(f"the model gives {unknown.outcome.reason} and {known.outcome.reason} in drop mode")
        await release_output(env)
        kinds = pfc_kinds(env.pfc_frames)
        if kinds != ["xoff", "xon"]:
            env.error(f"PFC frames {kinds}, one XOFF and the XON of drop mode expected")
        env.count_pfc(kinds)
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 400000)


@cocotb.test()
async def pause_fields_changed_in_xoff(dut):
    """PAUSE_QUANTA and the MAC address written while a priority stays in XOFF appear in the next refresh."""
    env = CovEnv(dut, seed=826, port=1)
    cocotb.start_soon(env.watch_pfc())
    prio = 1
    settings = ((0x0100, 0x02AABBCCDD01), (0x0200, 0x02AABBCCDD02), (0xFFFF, 0x0E1122334455))

    def mac_text(mac):
        return ":".join(f"{(mac >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))

    async def body():
        await env.bring_up(qpns=(QPN,), shared_pool=3000,
                           queue_regs={(prio, regs.Q_XOFF): XOFF, (prio, regs.Q_XON): XON},
                           port_regs={regs.P_REFRESH: REFRESH, regs.P_CFG: (1 << (8 + prio)) | (7 << 1)},
                           global_regs={regs.STRICT_MASK: 1 << 7})
        seen = []
        for index, (quanta_value, mac) in enumerate(settings):
            await env.write(env.port_reg(regs.P_PAUSE_QUANTA), quanta_value)
            await env.write(env.port_reg(regs.P_MAC_LO), mac & 0xFFFFFFFF)
            await env.write(env.port_reg(regs.P_MAC_HI), mac >> 32)
            if index == 0:
                await pause_queue(env, prio, 0)
            start = len(env.pfc_frames)
            await ClockCycles(dut.clk, 2 * REFRESH + 100)
            frames = env.pfc_frames[start:]
            seen.append(len(frames))
            for frame in frames:
                if frame["times"][prio] != quanta_value or frame["src"] != mac_text(mac):
                    env.error(f"PFC frame with time 0x{frame['times'][prio]:04x} from {frame['src']}, "
                              f"0x{quanta_value:04x} from {mac_text(mac)} expected")
        if min(seen) < 1:
            env.error(f"PFC frames after each change: {seen}")
        await release_output(env)
        await ClockCycles(dut.clk, 300)
        env.count_pfc(pfc_kinds(env.pfc_frames))
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 300000)
