import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from lib_bench import start


def idle(dut):
    dut.ram_en.value = 0
    dut.ram_we.value = 0


async def access(dut, address, write_data=None):
    """One enabled cycle; returns the read data seen the cycle after a read."""
    dut.ram_en.value = 1
    dut.ram_we.value = int(write_data is not None)
    dut.ram_addr.value = address
    dut.ram_wdata.value = write_data if write_data is not None else 0
    await RisingEdge(dut.clk)
    idle(dut)


async def read_word(dut, address):
    await access(dut, address)
    await FallingEdge(dut.clk)
    value = int(dut.ram_rdata.value)
    await RisingEdge(dut.clk)
    return value


async def wake(dut, wake_cycles):
    """Drop sleep and count the edges until ram_awake rises."""
    dut.ram_sleep.value = 0
    for edge in range(wake_cycles + 2):
        await FallingEdge(dut.clk)
        if int(dut.ram_awake.value):
            await RisingEdge(dut.clk)
            return edge
        await RisingEdge(dut.clk)
    return None


@cocotb.test()
async def contents_and_sleep(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    wake_cycles = int(dut.WAKE_CYCLES.value)
    idle(dut)
    dut.ram_addr.value = 0
    dut.ram_wdata.value = 0
    dut.ram_sleep.value = 0
    await start(dut)

    await FallingEdge(dut.clk)
    assert int(dut.ram_awake.value) == 1, "not awake after reset with sleep low"
    await RisingEdge(dut.clk)

    # fill
    contents = {}
    addresses = random.sample(range(depth), min(depth, 256))
    for address in addresses:
        contents[address] = random.getrandbits(width)
        await access(dut, address, contents[address])

    # read back with one-cycle latency, data holding over writes and idle cycles
    for address in random.sample(addresses, len(addresses) // 2):
        value = await read_word(dut, address)
        assert value == contents[address], f"address {address}: {value:#x}"
        await access(dut, addresses[0], contents[addresses[0]])
        await FallingEdge(dut.clk)
        assert int(dut.ram_rdata.value) == value, "read data changed on a write"
        await RisingEdge(dut.clk)

    # sleep
    last = int(dut.ram_rdata.value)
    dut.ram_sleep.value = 1
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert int(dut.ram_awake.value) == 0, "awake while asleep"
        assert int(dut.ram_rdata.value) == last, "read data changed in sleep"
        await RisingEdge(dut.clk)

    edges = await wake(dut, wake_cycles)
    assert edges == wake_cycles, f"awake after {edges} edges, expected {wake_cycles}"

    # contents kept
    for address in addresses:
        value = await read_word(dut, address)
        assert value == contents[address], f"address {address} after sleep: {value:#x}"


@cocotb.test()
async def short_sleep(dut):
    wake_cycles = int(dut.WAKE_CYCLES.value)
    idle(dut)
    dut.ram_addr.value = 0
    dut.ram_wdata.value = 0
    dut.ram_sleep.value = 1
    await start(dut)

    # asleep out of reset, then a one-cycle sleep pulse restarts the wake time
    await FallingEdge(dut.clk)
    assert int(dut.ram_awake.value) == 0
    await RisingEdge(dut.clk)
    dut.ram_sleep.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.ram_sleep.value = 1
    await RisingEdge(dut.clk)
    edges = await wake(dut, wake_cycles)
    assert edges == wake_cycles, f"awake after {edges} edges, expected {wake_cycles}"
