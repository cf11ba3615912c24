import cocotb

from kprate import CARVE_KINDS, WIRE_100G, run_rate, sweep_plan

SEED = 703
# far above the backlog of a host that drains at line rate, so every READ response fits
CARVE = 1000


@cocotb.test()
async def length_sweep_carve(dut):
    """The length sweep at 100 Gb/s with READ responses among the kinds and CARVE set."""
    plans = sweep_plan(1, SEED, kinds=CARVE_KINDS)
    await run_rate(dut, "KP1 length sweep at 100 Gb/s with READ responses carved", plans, 1, 512, WIRE_100G, SEED,
                   True, 200000, carve=CARVE)
