import random

import cocotb
from cocotb.triggers import Timer

import secded_model

WORDS = 3000


@cocotb.test()
async def encode_matches_model(dut):
    secded_model.check_code()
    patterns = [0, (1 << 64) - 1] + [1 << bit for bit in range(64)]
    patterns += [random.getrandbits(64) for _ in range(WORDS)]
    for data in patterns:
        dut.data_in.value = data
        await Timer(1, unit="ns")
        got = int(dut.code_out.value)
        want = secded_model.encode(data)
        assert got == want, f"data {data:#018x}: code {got:#020x}, expected {want:#020x}"
