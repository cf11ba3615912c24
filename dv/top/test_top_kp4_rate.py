import cocotb

from kprate import RUN_LENGTHS, WIRE_25G, run_plan, run_rate

SEED = 741


@cocotb.test()
async def short_frame_runs(dut):
    """256 frames a port each of 64, 65, 127, 128 and 129 bytes, all four ports at 25 Gb/s at once."""
    plans = run_plan(4, RUN_LENGTHS, 256)
    await run_rate(dut, "KP4 short runs at 4 x 25 Gb/s", plans, 4, 128, WIRE_25G, SEED, True, 100000)
