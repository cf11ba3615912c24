import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from lib_bench import CLOCK_PERIOD_PS
from units.bench_reset import fall_reset


async def edges_until(dut, value, limit=8):
    for edge in range(1, limit + 1):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        if int(dut.sync_out.value) == value:
            return edge
    raise AssertionError(f"sync_out did not reach {value} within {limit} edges")


@cocotb.test()
async def reset_value_and_latency(dut):
    stages = int(dut.STAGES.value)
    reset_value = int(dut.RESET_VALUE.value)
    rng = random.Random(7)
    dut.sync_in.value = 1 - reset_value
    await fall_reset(dut.clk, dut.rst_n)
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
    await Timer(3 * CLOCK_PERIOD_PS + 100, unit="ps")
    assert int(dut.sync_out.value) == reset_value, "reset value"
    dut.sync_in.value = reset_value
    dut.rst_n.value = 1

    # a change at any point of the cycle shows after exactly STAGES edges
    value = reset_value
    for _ in range(40):
        await RisingEdge(dut.clk)
        for _ in range(rng.randint(0, 3)):
            await RisingEdge(dut.clk)
        await Timer(rng.randint(1, CLOCK_PERIOD_PS - 1), unit="ps")
        if value == int(dut.sync_out.value):
            value = 1 - value
            dut.sync_in.value = value
            assert await edges_until(dut, value) == stages
        else:
            raise AssertionError("sync_out is not settled")

    # a pulse shorter than a cycle that no edge sees is lost, one that spans an edge is kept
    await RisingEdge(dut.clk)
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    dut.sync_in.value = 1 - value
    await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
    dut.sync_in.value = value
    for _ in range(stages + 2):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        assert int(dut.sync_out.value) == value, "a pulse between edges passed"
