import random

import cocotb

from kpenv import watchdog
from kppartner import Traffic, check_carved, finish_lossless, mixed_stalls, zero_loss
from test_top_pfc_partner_kp4 import MAX_FRAME, MIN_CROSSINGS, PORTS, RESPONSE_SHORTEST, make_env, setup

READ_SHARE = 0.3
# per port, within the buffer less the held cells of KP4 with the shared pool, floors and headroom, and large
# enough that no READ response misses it
CARVE = 1000


@cocotb.test()
async def lossless_partner_zero_loss_carve(dut):
    """The four-port zero-loss case with CARVE set and a share of READ responses on lossless 3 and 4."""
    env, headroom = make_env(dut, 711, RESPONSE_SHORTEST)
    rng = random.Random(711)
    traffic = Traffic(rng, MAX_FRAME, read_share=READ_SHARE)

    async def body():
        await setup(env, headroom, carve=CARVE)
        stalls = mixed_stalls(rng, 0.3, (300, 3000), (3000, 6000))
        await zero_loss(env, traffic, tuple(range(PORTS)), MIN_CROSSINGS, 100000, stalls, lossy_share=0.15)
        check_carved(env, traffic, CARVE)
        await finish_lossless(env, MIN_CROSSINGS)

    await watchdog(body(), 150000)
