import random

import cocotb

from csr_bench import CsrBench
from csr_map import register_map


@cocotb.test()
async def byte_lanes_of_every_register(dut):
    bench = CsrBench(dut)
    await bench.start()
    for reg in register_map(bench.num_ports):
        # clamped fields store a lane merge through their range, so they are left to the range tests
        if reg.kind != "RW" or reg.low != 0 or reg.high != 0xFFFFFFFF:
            continue
        value = reg.stored(random.getrandbits(32))
        await bench.write_ok(reg.addr, value)
        for lane in range(4):
            if not (reg.mask >> (8 * lane)) & 0xFF:
                continue
            byte = random.getrandbits(8)
            await bench.write_ok(reg.addr + lane, byte, length=1)
            value = reg.stored((value & ~(0xFF << (8 * lane))) | (byte << (8 * lane)))
            got = await bench.read_ok(reg.addr)
            assert got == value, (
                f"{reg.name} at {reg.addr:#06x}: byte {byte:#04x} in lane {lane} read back as {got:#x}, "
                f"expected {value:#x}"
            )
