import cocotb

from kprate import RUN_LENGTHS, WIRE_100G, run_plan, run_rate

SEED = 701


@cocotb.test()
async def short_frame_runs(dut):
    """512 frames each of 64, 65, 127, 128 and 129 bytes at 100 Gb/s, every kind that fits the length."""
    plans = run_plan(1, RUN_LENGTHS, 512)
    await run_rate(dut, "KP1 short runs at 100 Gb/s", plans, 1, 512, WIRE_100G, SEED, True, 100000)
