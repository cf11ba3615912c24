import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lib_bench import CLOCK_PERIOD_PS


async def count_pulses(dut, cycles):
    pulses = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
        pulses += int(dut.gate_clk.value)
    return pulses


@cocotb.test()
async def gating(dut):
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
    dut.gate_en.value = 0
    dut.test_en.value = 0
    await FallingEdge(dut.clk)
    assert await count_pulses(dut, 10) == 0

    dut.gate_en.value = 1
    await FallingEdge(dut.clk)
    assert await count_pulses(dut, 10) == 10

    dut.gate_en.value = 0
    dut.test_en.value = 1
    await FallingEdge(dut.clk)
    assert await count_pulses(dut, 10) == 10


@cocotb.test()
async def enable_change_while_high(dut):
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
    dut.gate_en.value = 1
    dut.test_en.value = 0
    await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(CLOCK_PERIOD_PS // 8, unit="ps")

    # the latch is closed while clk is high, so the pulse must complete
    dut.gate_en.value = 0
    await Timer(CLOCK_PERIOD_PS // 8, unit="ps")
    assert int(dut.gate_clk.value) == 1, "gated clock cut short"
    await FallingEdge(dut.clk)
    assert await count_pulses(dut, 4) == 0
