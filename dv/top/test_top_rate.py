import cocotb

from kprate import RUN_LENGTHS, WIRE_100G, run_plan, run_rate, sweep_plan

SEED = 701


@cocotb.test()
async def short_frame_runs(dut):
    """512 frames each of 64, 65, 127, 128 and 129 bytes at 100 Gb/s, every kind that fits the length."""
    plans = run_plan(1, RUN_LENGTHS, 512)
    await run_rate(dut, "KP1 short runs at 100 Gb/s", plans, 1, 512, WIRE_100G, SEED, True, 100000)


@cocotb.test()
async def length_sweep(dut):
    """Every length modulo 64 from 64 to 9,216 bytes and the edges, four kinds a length, at 100 Gb/s."""
    plans = sweep_plan(1, SEED + 1)
    await run_rate(dut, "KP1 length sweep at 100 Gb/s", plans, 1, 512, WIRE_100G, SEED + 1, True, 200000)
