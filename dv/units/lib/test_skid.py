import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from lib_bench import start

CYCLES = 6000


async def run_stream(dut, valid_rate, ready_rate, cycles):
    width = int(dut.WIDTH.value)
    sent = deque()
    received = 0
    in_valid = 0
    in_data = 0
    stalled_out = None
    for cycle in range(cycles):
        # the source holds valid and data until accepted
        if not in_valid and random.random() < valid_rate:
            in_valid = 1
            in_data = random.getrandbits(width)
        out_ready = int(random.random() < ready_rate)
        dut.in_valid.value = in_valid
        dut.in_data.value = in_data
        dut.out_ready.value = out_ready

        await FallingEdge(dut.clk)
        out_valid = int(dut.out_valid.value)
        if stalled_out is not None:
            assert out_valid, f"cycle {cycle}: out_valid dropped before out_ready"
            assert int(dut.out_data.value) == stalled_out, f"cycle {cycle}: out_data changed"
        stalled_out = None
        if out_valid:
            got = int(dut.out_data.value)
            assert sent, f"cycle {cycle}: output with nothing sent"
            if out_ready:
                want = sent.popleft()
                assert got == want, f"cycle {cycle}: out_data {got:#x}, expected {want:#x}"
                received += 1
            else:
                stalled_out = got
        if in_valid and int(dut.in_ready.value):
            sent.append(in_data)
            in_valid = 0

        await RisingEdge(dut.clk)
    return received


@cocotb.test()
async def random_ready(dut):
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.out_ready.value = 0
    await start(dut)
    received = await run_stream(dut, 0.7, 0.5, CYCLES)
    dut._log.info("%d words through", received)
    assert received > CYCLES // 4


@cocotb.test()
async def full_rate(dut):
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.out_ready.value = 0
    await start(dut)
    cycles = 200
    received = await run_stream(dut, 1.0, 1.0, cycles)
    # one word per cycle once the output register has filled
    assert received >= cycles - 2, f"{received} words in {cycles} cycles"
