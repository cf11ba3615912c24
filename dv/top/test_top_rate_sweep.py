import cocotb

from kprate import WIRE_100G, run_rate, sweep_plan

SEED = 702


@cocotb.test()
async def length_sweep(dut):
    """Every length modulo 64 from 64 to 9,216 bytes and the edges, four kinds a length, at 100 Gb/s."""
    plans = sweep_plan(1, SEED)
    await run_rate(dut, "KP1 length sweep at 100 Gb/s", plans, 1, 512, WIRE_100G, SEED, True, 200000)


@cocotb.test()
async def length_sweep_telem(dut):
    """The same sweep with TELEM.EN set, so that every packet carries a trailer in place of its FCS."""
    plans = sweep_plan(1, SEED)
    await run_rate(dut, "KP1 length sweep at 100 Gb/s with trailers", plans, 1, 512, WIRE_100G, SEED, True, 200000,
                   telem=True)
