import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import watchdog
from kppower import LINE_GBPS, FrameMaker, PacedSource, PowerEnv, QPNS

GATED_TARGET = 0.70
SLEEP_FLOOR = 5
LOAD_SHARE = 0.10
WARM_UP = 20000
WINDOW = 100000


async def tenth_load(dut, seed):
    """Runs every port at a tenth of its line rate with the host draining; returns the gated fraction."""
    env = PowerEnv(dut, seed)
    maker = FrameMaker(random.Random(seed))
    sources = [PacedSource(env, port, LINE_GBPS[env.num_ports] * LOAD_SHARE, maker) for port in range(env.num_ports)]
    for port, source in enumerate(sources):
        env.driver.set_source(port, source)

    await env.bring_up()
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
