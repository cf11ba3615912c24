import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import rx_model as m
from test_kp_icrc import run_frames, setup


@cocotb.test()
async def busy_follows_open_frames(dut):
    """A port is busy from a frame's first cell until its last, and idle once its verdicts are out."""
    rng = random.Random(21)
    bus, verdicts, num_ports = await setup(dut)
    open_frame = [False] * num_ports

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            busy = int(dut.ic_busy.value)
            for port in range(num_ports):
                if open_frame[port]:
                    assert (busy >> port) & 1, f"port {port} is between the cells of a frame but not busy"
            if int(dut.ig_cell_valid.value):
                port = int(dut.ig_cell_port.value)
                open_frame[port] = not int(dut.ig_cell_last.value)

    cocotb.start_soon(watch())
    frames = [(rng.randrange(num_ports), m.random_roce(rng, 200, 1500)[0], 0) for _ in range(30)]
    await run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.8)
    await bus.wait(20)
    assert int(dut.ic_busy.value) == 0, f"ic_busy is {int(dut.ic_busy.value):#x} with no frame in flight"
