import cocotb

from kprate import CARVE_KINDS, WIRE_25G, run_rate, sweep_plan

SEED = 743
CARVE = 400
# the shared pool, floors and carves of the four ports within the buffer less the held cells of KP4
SHARED_POOL = 12000


@cocotb.test()
async def length_sweep_carve(dut):
    """The four-port length sweep at 25 Gb/s a port with READ responses among the kinds and CARVE set."""
    plans = sweep_plan(4, SEED, kinds=CARVE_KINDS)
    await run_rate(dut, "KP4 length sweep at 4 x 25 Gb/s with READ responses carved", plans, 4, 128, WIRE_25G, SEED,
                   True, 200000, carve=CARVE, shared_pool=SHARED_POOL)
