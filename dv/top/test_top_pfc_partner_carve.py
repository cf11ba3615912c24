import cocotb

from kppartner import zero_loss_carve
from test_top_pfc_partner import MAX_FRAME, MIN_CROSSINGS, RESPONSE_SHORTEST, make_env, setup

# the shared pool, floors, headroom and carve stay within the buffer less the held cells, and the carve is large
# enough that no READ response misses it
CARVE = 2500


@cocotb.test()
async def lossless_partner_zero_loss_carve(dut):
    """The zero-loss case with CARVE set and a share of READ responses on lossless 3 and 4."""
    await zero_loss_carve(dut, make_env, setup, seed=511, response=RESPONSE_SHORTEST, ports=(0,), carve=CARVE,
                          max_frame=MAX_FRAME, minimum=MIN_CROSSINGS, traffic_cycles=120000, bound=200000, busy=0.6,
                          stall=(1500, 3000))
