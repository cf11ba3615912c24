import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from lib_bench import start

CYCLES = 6000


def phase_rates(cycle):
    # alternate fill-heavy, drain-heavy and balanced stretches so that
    # full and empty are both reached many times
    phase = (cycle // 200) % 3
    return ((0.9, 0.3), (0.3, 0.9), (0.6, 0.6))[phase]


@cocotb.test()
async def random_push_pop(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    bypass = int(dut.BYPASS.value) != 0
    dut.wr_valid.value = 0
    dut.wr_data.value = 0
    dut.rd_ready.value = 0
    await start(dut)

    expected = deque()
    pushes = 0
    seen_full = 0
    seen_empty = 0
    for cycle in range(CYCLES):
        write_rate, read_rate = phase_rates(cycle)
        wr_valid = int(random.random() < write_rate)
        rd_ready = int(random.random() < read_rate)
        wr_data = random.getrandbits(width)
        dut.wr_valid.value = wr_valid
        dut.wr_data.value = wr_data
        dut.rd_ready.value = rd_ready

        await FallingEdge(dut.clk)
        occupancy = len(expected)
        assert int(dut.count.value) == occupancy, f"cycle {cycle}: count"
        assert int(dut.full.value) == int(occupancy == depth), f"cycle {cycle}: full"
        assert int(dut.empty.value) == int(occupancy == 0), f"cycle {cycle}: empty"
        # a bypass queue passes a write through when empty and takes one when full and read
        wr_ready = occupancy < depth or (bypass and rd_ready)
        rd_valid = occupancy > 0 or (bypass and wr_valid)
        assert int(dut.wr_ready.value) == int(wr_ready), f"cycle {cycle}: wr_ready"
        assert int(dut.rd_valid.value) == int(rd_valid), f"cycle {cycle}: rd_valid"
        seen_full += occupancy == depth
        seen_empty += occupancy == 0

        push = wr_valid and wr_ready
        if push:
            expected.append(wr_data)
            pushes += 1
        if rd_ready and rd_valid:
            got = int(dut.rd_data.value)
            want = expected.popleft()
            assert got == want, f"cycle {cycle}: rd_data {got:#x}, expected {want:#x}"

        await RisingEdge(dut.clk)

    dut._log.info("%d pushes, %d cycles full, %d cycles empty", pushes, seen_full, seen_empty)
    assert seen_full > 0 and seen_empty > 0
