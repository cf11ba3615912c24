import cocotb

from kprate import WIRE_25G, run_rate, sweep_plan

SEED = 742


@cocotb.test()
async def length_sweep(dut):
    """The length sweep spread over the four ports, every port at 25 Gb/s at once."""
    plans = sweep_plan(4, SEED)
    await run_rate(dut, "KP4 length sweep at 4 x 25 Gb/s", plans, 4, 128, WIRE_25G, SEED, True, 200000)


@cocotb.test()
async def length_sweep_telem(dut):
    """The same sweep with TELEM.EN set on every port, so that every packet carries a trailer."""
    plans = sweep_plan(4, SEED)
    await run_rate(dut, "KP4 length sweep at 4 x 25 Gb/s with trailers", plans, 4, 128, WIRE_25G, SEED, True,
                   200000, telem=True)
