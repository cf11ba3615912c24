import cocotb

from kprate import RUN_LENGTHS, run_plan, run_rate, sweep_plan

SEED = 751


@cocotb.test()
async def beat_every_cycle(dut):
    """The short runs and the sweep of the KP4 line-rate test with a MAC beat every cycle on every port."""
    runs = run_plan(4, RUN_LENGTHS, 256)
    sweep = sweep_plan(4, SEED)
    plans = [runs[port] + sweep[port] for port in range(4)]
    await run_rate(dut, "KP4 with a MAC beat every cycle", plans, 4, 128, None, SEED, False, 200000)
