import random

import cocotb
from cocotb.triggers import Timer

import secded_model

WORDS = 40
DOUBLE_FLIPS = 3000


async def decode(dut, code):
    dut.code_in.value = code
    await Timer(1, unit="ns")
    return int(dut.data_out.value), int(dut.err_single.value), int(dut.err_double.value)


@cocotb.test()
async def clean_words(dut):
    for _ in range(WORDS * 10):
        data = random.getrandbits(64)
        got = await decode(dut, secded_model.encode(data))
        assert got == (data, 0, 0), f"data {data:#018x}: {got}"


@cocotb.test()
async def every_single_flip(dut):
    for _ in range(WORDS):
        data = random.getrandbits(64)
        code = secded_model.encode(data)
        for bit in range(72):
            flipped = code ^ (1 << bit)
            assert secded_model.decode(flipped) == (data, True, False)
            got = await decode(dut, flipped)
            assert got == (data, 1, 0), f"data {data:#018x} bit {bit}: {got}"


@cocotb.test()
async def random_double_flips(dut):
    for _ in range(DOUBLE_FLIPS):
        data = random.getrandbits(64)
        code = secded_model.encode(data)
        first, second = random.sample(range(72), 2)
        flipped = code ^ (1 << first) ^ (1 << second)
        assert secded_model.decode(flipped)[1:] == (False, True)
        data_out, single, double = await decode(dut, flipped)
        assert (single, double) == (0, 1), f"bits {first},{second}: single {single} double {double}"
