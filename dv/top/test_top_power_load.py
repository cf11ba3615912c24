import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import regs, watchdog
from kppower import LINE_GBPS, FrameMaker, PacedSource, PfcRxSource, PowerEnv, QPNS, enable_pause_reception
from kprate import paused_share, watch_tx_pause
from kprx import quantum

GATED_TARGET = 0.70
SLEEP_FLOOR = 5
LOAD_SHARE = 0.10
WARM_UP = 20000
WINDOW = 100000

# one PFC frame per port every few thousand cycles, each pause a few hundred cycles long
PFC_PERIOD = 3000
PFC_PAUSE_CYCLES = (200, 900)


async def tenth_load(dut, seed, pause_frames=False, telem=False, carve=0, read_share=0.0, shared_pool=14000):
    """Runs every port at a tenth of its line rate with the host draining; returns the gated fraction.

    With pause_frames, pause reception is on for every priority and each port also receives a PFC frame every
    PFC_PERIOD cycles, whose times are checked on tx_pause. With telem, TELEM.EN is set on every port before the
    traffic. With carve, CARVE of every port is set to it and read_share of the frames are READ responses."""
    env = PowerEnv(dut, seed)
    maker = FrameMaker(random.Random(seed), read_share=read_share)
    sources = [PacedSource(env, port, LINE_GBPS[env.num_ports] * LOAD_SHARE, maker) for port in range(env.num_ports)]
    feeds = sources
    if pause_frames:
        rng = random.Random(seed + 1)
        cycles = quantum(regs.PFC_RX_RATE_RESET[env.num_ports])
        feeds = [PfcRxSource(source, port, PFC_PERIOD, 500 + port * PFC_PERIOD // env.num_ports, rng, cycles,
                             PFC_PAUSE_CYCLES) for port, source in enumerate(sources)]
    for port, feed in enumerate(feeds):
        env.driver.set_source(port, feed)

    pauses = watch_tx_pause(env) if pause_frames else None
    await env.bring_up(telem=telem, carve=carve, shared_pool=shared_pool)
    if pause_frames:
        await enable_pause_reception(pauses)
    monitor = env.attach_monitor()
    await env.wait_banks_asleep()
    monitor.watch_sleep(SLEEP_FLOOR)
    for source in sources:
        source.start()

    await ClockCycles(dut.clk, WARM_UP)
    total_start, off_start = monitor.counts()
    frames_start = env.received
    await ClockCycles(dut.clk, WINDOW)
    total_end, off_end = monitor.counts()
    frames = env.received - frames_start
    for source in sources:
        source.stop()
    await env.wait_sources(sources)
    await env.drain()
    monitor.end_sleep_watch("bank sleep at a tenth of line rate")

    total = total_end - total_start
    gated = (off_end - off_start) / total if total else 0.0
    offered = sum(source.bytes_per_cycle for source in sources) * 8 / 3
    env.log.info("gated fraction %.4f over %d cycles after %d of warm-up (%d of %d register-bit cycles), "
                 "%.2f Gb/s offered on %d ports, %d packets delivered in the window", gated, WINDOW, WARM_UP,
                 off_end - off_start, total, offered, env.num_ports, frames)
    if pause_frames:
        sent = [len(feed.records) for feed in feeds]
        rises = sum(len(bits) for port in pauses.nic.rises for bits in port)
        env.log.info("PFC frames sent per port %s, %d loaded the timers; tx_pause checked to cycle %d, %d rises, "
                     "high in %.4f of the priority cycles", sent, len(pauses.acted), pauses.nic.checked, rises,
                     paused_share(pauses, pauses.nic.checked))
        if not all(sent):
            env.error(f"a port received no PFC frame: {sent}")
        if len(pauses.acted) != sum(sent):
            env.error(f"{sum(sent)} PFC frames sent, {len(pauses.acted)} loaded the timer model")
    if telem:
        env.check_stamped()
    if carve:
        env.check_carved(maker, carve)
    if not total:
        env.error("the monitor counted no register-bit cycle in the window")
    if not frames:
        env.error("no packet reached the host in the window")
    if gated < GATED_TARGET:
        env.error(f"gated fraction {gated:.4f} at a tenth of line rate, target {GATED_TARGET:.2f}")
    await env.finish(qpns=QPNS)


@cocotb.test()
async def tenth_load_gated_fraction(dut):
    """A tenth of line rate of the RoCEv2 length mix: gated register bits and sleeping banks."""
    await watchdog(tenth_load(dut, 701), 400000)


@cocotb.test()
async def tenth_load_with_pause_frames(dut):
    """The same load with pause reception on every priority and a PFC frame per port every few thousand cycles."""
    await watchdog(tenth_load(dut, 701, pause_frames=True), 400000)


@cocotb.test()
async def tenth_load_telem(dut):
    """The same load with TELEM.EN set on every port, so that every packet carries a trailer."""
    await watchdog(tenth_load(dut, 701, telem=True), 400000)
