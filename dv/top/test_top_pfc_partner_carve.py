import random

import cocotb

from kpenv import watchdog
from kppartner import Traffic, check_carved, finish_lossless, mixed_stalls, zero_loss
from test_top_pfc_partner import MAX_FRAME, MIN_CROSSINGS, RESPONSE_SHORTEST, make_env, setup

READ_SHARE = 0.3
# The shared pool, floors, headroom and carve stay within the buffer less the held cells, and the carve is large
# enough that no READ response misses it.
CARVE = 2500


@cocotb.test()
async def lossless_partner_zero_loss_carve(dut):
    """The zero-loss case with CARVE set and a share of READ responses on lossless 3 and 4."""
    env, headroom = make_env(dut, 511, RESPONSE_SHORTEST)
    rng = random.Random(511)
    traffic = Traffic(rng, MAX_FRAME, read_share=READ_SHARE)

    async def body():
        await setup(env, headroom, carve=CARVE)
        stalls = mixed_stalls(rng, 0.6, (300, 3000), (1500, 3000))
        await zero_loss(env, traffic, (0,), MIN_CROSSINGS, 120000, stalls)
        check_carved(env, traffic, CARVE)
        await finish_lossless(env, MIN_CROSSINGS)

    await watchdog(body(), 200000)
