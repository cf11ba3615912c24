"""The TELEM register of each port and the enable it drives."""

import random

import cocotb

from csr_bench import RESP_OKAY, CsrBench
from csr_map import port_base

TELEM = 0x054
WATCHDOG_US = 200


async def start(dut):
    bench = CsrBench(dut)
    await bench.start()
    return bench


def enables(bench):
    return bench.output("cs_telem_en", 0, bench.num_ports)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def telem_per_port(dut):
    """EN resets to 0 and keeps bit 0 only, each port drives its own bit, and a write leaves the other ports alone."""
    bench = await start(dut)
    ports = bench.num_ports
    assert enables(bench) == 0
    for port in range(ports):
        assert await bench.read_ok(port_base(port) + TELEM) == 0

    rng = random.Random(7)
    want = 0
    for _ in range(40):
        port = rng.randrange(ports)
        bit = rng.getrandbits(1)
        await bench.write_ok(port_base(port) + TELEM, (rng.getrandbits(31) << 1) | bit)
        want = (want & ~(1 << port)) | (bit << port)
        await bench.wait(1)
        assert enables(bench) == want, f"cs_telem_en {enables(bench):#x}, expected {want:#x}"
        for other in range(ports):
            assert await bench.read_ok(port_base(other) + TELEM) == (want >> other) & 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def telem_byte_lanes(dut):
    """Only a write with byte lane 0 changes EN."""
    bench = await start(dut)
    addr = port_base(0) + TELEM
    await bench.write_ok(addr, 1)
    for lane in (1, 2, 3):
        resp = await bench.axil.write(addr + lane, bytes(4 - lane))
        assert int(resp.resp) == RESP_OKAY
        assert await bench.read_ok(addr) == 1, "a write without lane 0 cleared EN"
    await bench.write_ok(addr, 0xFFFFFFFE)
    assert await bench.read_ok(addr) == 0
    assert enables(bench) & 1 == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def telem_in_force_at_response(dut):
    """A TELEM write drives cs_telem_en no later than the cycle in which its s_axil_bvalid rises."""
    bench = await start(dut)
    bench.watch = ["cs_telem_en", "s_axil_bvalid"]
    for port in range(bench.num_ports):
        for bit in (1, 0):
            bench.samples = {}
            await bench.wait(2)
            await bench.write_ok(port_base(port) + TELEM, bit)
            await bench.wait(3)
            bvalid = bench.samples["s_axil_bvalid"]
            trace = [(value >> port) & 1 for value in bench.samples["cs_telem_en"]]
            rise = next(i for i in range(1, len(bvalid)) if bvalid[i] and not bvalid[i - 1])
            steps = [i for i in range(1, len(trace)) if trace[i] != trace[i - 1]]
            assert len(steps) == 1, f"port {port}: cs_telem_en changed {len(steps)} times"
            assert steps[0] <= rise, f"port {port}: EN changed {steps[0] - rise} cycles after the response"
