import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lib_bench import CLOCK_PERIOD_PS
from units.bench_reset import fall_reset


@cocotb.test()
async def assert_and_release(dut):
    stages = int(dut.STAGES.value)
    await fall_reset(dut.clk, dut.rst_n_in)
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
    await Timer(5 * CLOCK_PERIOD_PS, unit="ps")
    assert int(dut.rst_n_out.value) == 0

    # release takes exactly STAGES edges
    await FallingEdge(dut.clk)
    dut.rst_n_in.value = 1
    for edge in range(stages):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        assert int(dut.rst_n_out.value) == int(edge == stages - 1), f"edge {edge}"

    # assertion does not wait for the clock
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    dut.rst_n_in.value = 0
    await Timer(1, unit="ps")
    assert int(dut.rst_n_out.value) == 0, "reset assertion waited for a clock edge"
