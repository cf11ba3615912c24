"""Clock and reset shared by the library unit tests."""

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000


def start_clock(dut):
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()


async def start(dut, cycles=3):
    # the wrappers that hold clock gates take the scan enable, held low here
    if hasattr(dut, "scan_en"):
        dut.scan_en.value = 0
    await fall_reset(dut.clk, dut.rst_n)
    start_clock(dut)
    await ClockCycles(dut.clk, cycles)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
