import cocotb

from kppartner import zero_loss_carve
from test_top_pfc_partner_kp4 import MAX_FRAME, MIN_CROSSINGS, PORTS, RESPONSE_SHORTEST, make_env, setup

# per port, within the buffer less the held cells of KP4 with the shared pool, floors and headroom, and large
# enough that no READ response misses it
CARVE = 1000


@cocotb.test()
async def lossless_partner_zero_loss_carve(dut):
    """The four-port zero-loss case with CARVE set and a share of READ responses on lossless 3 and 4."""
    await zero_loss_carve(dut, make_env, setup, seed=711, response=RESPONSE_SHORTEST, ports=tuple(range(PORTS)),
                          carve=CARVE, max_frame=MAX_FRAME, minimum=MIN_CROSSINGS, traffic_cycles=100000,
                          bound=150000, busy=0.3, stall=(3000, 6000), lossy_share=0.15)
