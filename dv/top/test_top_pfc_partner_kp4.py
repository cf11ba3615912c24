import random

import cocotb

from kpenv import watchdog
from kppartner import PartnerEnv, Traffic, bring_up, check_stamped, finish_lossless, mixed_stalls, zero_loss

PORTS = 4
NUM_CELLS_USABLE = 16384 - 256
WIRE_RATE = 9.375
MAX_FRAME = 9216
LOSSLESS = (3, 4)
FLOOR = 32
XOFF = 200
XON = 100
SHARED_POOL = 4000
ALPHA = 7
PAUSE_QUANTA = 0x800
REFRESH = 8000
CABLE = 100

MIN_CROSSINGS = 3
MIN_CROSSINGS_LONGEST = 2

RESPONSE_SHORTEST = 0
RESPONSE_LONGEST = PartnerEnv.largest_response((NUM_CELLS_USABLE - 8 * PORTS * FLOOR - SHARED_POOL) // PORTS,
                                               len(LOSSLESS), MAX_FRAME, CABLE, WIRE_RATE)


def make_env(dut, seed, response, lossless=LOSSLESS, refresh=REFRESH, grant_delay=None):
    env = PartnerEnv(dut, seed, PORTS, lossless, response, CABLE, PAUSE_QUANTA, refresh, grant_delay=grant_delay)
    headroom = PartnerEnv.headroom(len(lossless), MAX_FRAME, response, CABLE, WIRE_RATE)
    env.log.info("response delay %d cycles, cable %d cycles, headroom %d cells a port for %d lossless priorities",
                 response, CABLE, headroom, len(lossless))
    return env, headroom


async def setup(env, headroom, ports=tuple(range(PORTS)), **extra):
    config = dict(shared_pool=SHARED_POOL, floor=FLOOR, xoff=XOFF, xon=XON, alpha=ALPHA, max_frame=MAX_FRAME,
                  headroom=headroom, refresh=REFRESH, pause_quanta=PAUSE_QUANTA)
    config.update(extra)
    await bring_up(env, ports=ports, **config)


async def zero_loss_case(dut, seed, response, minimum, traffic_cycles, bound, busy=0.6, run=(300, 3000),
                         stall=(3000, 6000), telem=False):
    env, headroom = make_env(dut, seed, response)
    rng = random.Random(seed)
    traffic = Traffic(rng, MAX_FRAME)

    async def body():
        await setup(env, headroom, telem=telem)
        stalls = mixed_stalls(rng, busy, run, stall)
        await zero_loss(env, traffic, tuple(range(PORTS)), minimum, traffic_cycles, stalls, lossy_share=0.15)
        if telem:
            check_stamped(env)
        await finish_lossless(env, minimum)

    await watchdog(body(), bound)


@cocotb.test()
async def lossless_partner_zero_loss(dut):
    """Four partners at 25 Gb/s, shortest response, random host stalls, lossless 3 and 4 on every port."""
    await zero_loss_case(dut, 701, RESPONSE_SHORTEST, MIN_CROSSINGS, 100000, 150000, busy=0.3)


@cocotb.test()
async def lossless_partner_zero_loss_telem(dut):
    """The four-port zero-loss case with the same traffic and TELEM.EN set on every port."""
    await zero_loss_case(dut, 701, RESPONSE_SHORTEST, MIN_CROSSINGS, 100000, 150000, busy=0.3, telem=True)
