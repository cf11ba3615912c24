import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lib_bench import start_clock

CYCLES = 4000


@cocotb.test()
async def read_old_on_collision(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    start_clock(dut)
    dut.wr_en.value = 0
    dut.rd_en.value = 0
    dut.wr_addr.value = 0
    dut.rd_addr.value = 0
    dut.wr_data.value = 0
    await Timer(10, unit="ns")
    await RisingEdge(dut.clk)

    # known contents
    contents = []
    for address in range(depth):
        contents.append(random.getrandbits(width))
        dut.wr_en.value = 1
        dut.wr_addr.value = address
        dut.wr_data.value = contents[address]
        await RisingEdge(dut.clk)
    dut.wr_en.value = 0

    # random traffic, a third of reads on the written address
    expected = None
    collisions = 0
    for cycle in range(CYCLES):
        wr_en = int(random.random() < 0.6)
        rd_en = int(random.random() < 0.6)
        wr_addr = random.randrange(depth)
        rd_addr = wr_addr if random.random() < 0.33 else random.randrange(depth)
        wr_data = random.getrandbits(width)
        dut.wr_en.value = wr_en
        dut.wr_addr.value = wr_addr
        dut.wr_data.value = wr_data
        dut.rd_en.value = rd_en
        dut.rd_addr.value = rd_addr

        await FallingEdge(dut.clk)
        if expected is not None:
            got = int(dut.rd_data.value)
            assert got == expected, f"cycle {cycle}: rd_data {got:#x}, expected {expected:#x}"
        if rd_en:
            expected = contents[rd_addr]
            collisions += wr_en and rd_addr == wr_addr
        if wr_en:
            contents[wr_addr] = wr_data
        await RisingEdge(dut.clk)

    dut._log.info("%d read-write collisions", collisions)
    assert collisions > 0
