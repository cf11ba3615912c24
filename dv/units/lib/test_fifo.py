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


@cocotb.test()
async def idle_holds_state(dut):
    """Cycles without a stored push or pop leave the pointers, count and flags as they were, with
    their gated clock still, at every occupancy and with a write offered to a full queue."""
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    bypass = int(dut.BYPASS.value) != 0
    dut.wr_valid.value = 0
    dut.wr_data.value = 0
    dut.rd_ready.value = 0
    await start(dut)

    edges = 0

    async def count_edges():
        nonlocal edges
        while True:
            await RisingEdge(dut.u_state_gate.gate_clk)
            edges += 1

    cocotb.start_soon(count_edges())

    def state():
        return tuple(int(getattr(dut, name).value) for name in ("wr_ptr_q", "rd_ptr_q", "count_q", "full_q", "empty_q"))

    expected = deque()
    idle_cycles = 0
    for round_index in range(3 * (depth + 1)):
        target = round_index % (depth + 1)

        # fill or drain to the target with single pushes and pops
        while len(expected) != target:
            push = len(expected) < target
            data = random.getrandbits(width)
            dut.wr_valid.value = int(push)
            dut.wr_data.value = data
            dut.rd_ready.value = int(not push)
            await FallingEdge(dut.clk)
            if push:
                expected.append(data)
            else:
                assert int(dut.rd_data.value) == expected.popleft()
            await RisingEdge(dut.clk)

        # idle, with a write offered to a full queue unless it could pass through
        offer = int(target == depth and not bypass)
        dut.wr_valid.value = offer
        dut.rd_ready.value = 0
        await FallingEdge(dut.clk)
        before = state()
        edges_before = edges
        for _ in range(random.randint(3, 12)):
            dut.wr_data.value = random.getrandbits(width)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            assert state() == before, f"occupancy {target}: state {state()} moved from {before} while idle"
            idle_cycles += 1
        assert edges == edges_before, f"occupancy {target}: {edges - edges_before} gated clock edges while idle"
        assert int(dut.count.value) == target
        await RisingEdge(dut.clk)

    # drain and check the order
    dut.wr_valid.value = 0
    dut.rd_ready.value = 1
    while expected:
        await FallingEdge(dut.clk)
        assert int(dut.rd_data.value) == expected.popleft()
        await RisingEdge(dut.clk)
    dut.rd_ready.value = 0
    dut._log.info("%d idle cycles, %d gated clock edges", idle_cycles, edges)
