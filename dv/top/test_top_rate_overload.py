import cocotb

from kprate import RUN_LENGTHS, run_plan, run_rate, sweep_plan

SEED = 711


@cocotb.test()
async def beat_every_cycle(dut):
    """The short runs and the sweep of the line-rate test with a MAC beat every cycle; drops must be counted."""
    runs = run_plan(1, RUN_LENGTHS, 512)
    sweep = sweep_plan(1, SEED)
    plans = [runs[0] + sweep[0]]
    await run_rate(dut, "KP1 with a MAC beat every cycle", plans, 1, 512, None, SEED, False, 200000)
