import random

import cocotb

from kprate import KINDS, WIRE_25G, RateEnv, build_frame, kind_minimum, watchdog

PORTS = 4
SEED = 781
SHORT = 65
JUMBO = 9216

# one port at a beat every cycle beside three at 25 Gb/s, as the burst tolerance table gives it
TOLERANCE_CYCLES = 1900
SHORT_BEATS = 5
WITHIN = TOLERANCE_CYCLES // SHORT_BEATS
BEYOND = 4 * WITHIN
JUMBO_FRAMES = 16


def frames(length, count, rng, start):
    fitting = [kind for kind in KINDS if kind_minimum(kind) <= length]
    return [build_frame(fitting[index % len(fitting)], length, start + index, rng) for index in range(count)]


async def burst(dut, title, length, count, strict):
    """Port 0 at a beat every cycle with count frames of length, ports 1 to 3 at 25 Gb/s with 65-byte frames
    for as long, every port starting from an empty queue."""
    env = RateEnv(dut, SEED, PORTS, 128, WIRE_25G)
    env.driver.set_rate(0, None)
    rng = random.Random(SEED)

    async def body():
        await env.bring_up_rate()
        beats = -(-length // 16) * count
        other = int(beats * WIRE_25G / (SHORT + 20)) + 8
        env.load_wire(0, frames(length, count, rng, 0))
        for port in range(1, PORTS):
            env.load_wire(port, frames(SHORT, other, rng, 100000 * port))
        figures = await env.finish_rate(strict, lossless_ports=(1, 2, 3))
        env.report(title, figures)
        env.check()

    await watchdog(body(), 400000)


@cocotb.test()
async def jumbo_no_limit(dut):
    """9,216-byte frames at a beat every cycle on one port lose nothing, however long the burst."""
    await burst(dut, f"{JUMBO_FRAMES} frames of 9,216 bytes at a beat every cycle", JUMBO, JUMBO_FRAMES, True)


@cocotb.test()
async def short_within_tolerance(dut):
    """65-byte frames at a beat every cycle for the 1,900 cycles of the tolerance lose nothing."""
    await burst(dut, f"{WITHIN} frames of 65 bytes at a beat every cycle", SHORT, WITHIN, True)


@cocotb.test()
async def short_beyond_tolerance(dut):
    """Four times as long: frames of the fast port are lost, each one counted, and the other ports lose none."""
    await burst(dut, f"{BEYOND} frames of 65 bytes at a beat every cycle", SHORT, BEYOND, False)
