"""CE rewrite: IPv4 checksum recomputed from scratch, IPv6 traffic class."""

import random

import cocotb
from cocotb.triggers import Timer

SEED = 991
ECT0, ECT1, CE = 2, 1, 3


def ones_sum(words):
    total = 0
    for word in words:
        total += word
        total = (total & 0xFFFF) + (total >> 16)
    return total


def header_words(header):
    return [(header[i] << 8) | header[i + 1] for i in range(0, len(header), 2)]


def scratch_checksum(header):
    """IPv4 header checksum over the header with its checksum field zero."""
    zeroed = bytearray(header)
    zeroed[10] = zeroed[11] = 0
    return (~ones_sum(header_words(zeroed))) & 0xFFFF


def verifies(header):
    return ones_sum(header_words(header)) == 0xFFFF


def ipv4_header(rng, ihl, tos, ident=None):
    header = bytearray(rng.randrange(256) for _ in range(ihl * 4))
    header[0] = 0x40 | ihl
    header[1] = tos
    if ident is not None:
        header[4] = ident >> 8
        header[5] = ident & 0xFF
    header[10] = header[11] = 0
    csum = scratch_checksum(header)
    header[10], header[11] = csum >> 8, csum & 0xFF
    return header


def with_sum_ffff(rng, ihl, tos, sum_tos):
    """A header whose words other than the checksum sum to 0xFFFF when TOS is sum_tos.

    The identification field is solved for, so that the scratch checksum of
    that header is 0x0000.
    """
    header = ipv4_header(rng, ihl, sum_tos, ident=0)
    header[10] = header[11] = 0
    rest = ones_sum(header_words(header))
    ident = 0xFFFF - rest
    header[4], header[5] = ident >> 8, ident & 0xFF
    header[1] = tos
    csum = scratch_checksum(header)
    header[10], header[11] = csum >> 8, csum & 0xFF
    return header


def cell_with(rng, l3off, header):
    cell = bytearray(rng.randrange(256) for _ in range(64))
    cell[l3off:l3off + len(header)] = header
    return cell


async def apply(dut, cell, ipv, l3off, mark):
    """Load one cell into the hold register and read it back after the edge."""
    dut.rw_clk.value = 0
    dut.rw_data_in.value = int.from_bytes(bytes(cell), 'little')
    dut.rw_ipv.value = ipv
    dut.rw_l3off.value = l3off
    dut.rw_mark.value = mark
    await Timer(1, unit='ns')
    dut.rw_clk.value = 1
    await Timer(1, unit='ns')
    return bytearray(int(dut.rw_data_out.value).to_bytes(64, 'little'))


def check_ipv4(cell, out, l3off, ihl, mark, what):
    header = cell[l3off:l3off + ihl * 4]
    ecn = header[1] & 3
    if not (mark and ecn in (ECT0, ECT1)):
        if out != cell:
            raise AssertionError(f'{what}: data changed without a rewrite')
        return None
    new = out[l3off:l3off + ihl * 4]
    if new[1] != (header[1] | 3):
        raise AssertionError(f'{what}: TOS {new[1]:#x}, expected {header[1] | 3:#x}')
    csum = (new[10] << 8) | new[11]
    if csum != scratch_checksum(new):
        raise AssertionError(f'{what}: checksum {csum:#06x}, from scratch {scratch_checksum(new):#06x}')
    if not verifies(new):
        raise AssertionError(f'{what}: rewritten header does not verify')
    rest_in = cell[:l3off + 1] + cell[l3off + 2:l3off + 10] + cell[l3off + 12:]
    rest_out = out[:l3off + 1] + out[l3off + 2:l3off + 10] + out[l3off + 12:]
    if rest_in != rest_out:
        raise AssertionError(f'{what}: bytes outside TOS and checksum changed')
    return csum


@cocotb.test()
async def ipv4_random(dut):
    """Random IPv4 headers, options included, at every L3 offset."""
    rng = random.Random(SEED)
    results = set()
    for k in range(3000):
        l3off = rng.choice([14, 18, 22])
        ihl = rng.choice([5, 5, 6, 10])
        tos = rng.randrange(256)
        header = ipv4_header(rng, ihl, tos)
        cell = cell_with(rng, l3off, header)
        mark = rng.randrange(4) != 0
        out = await apply(dut, cell, 1, l3off, int(mark))
        csum = check_ipv4(cell, out, l3off, ihl, mark, f'case {k}')
        if csum is not None:
            results.add(csum)
    assert len(results) > 100


@cocotb.test()
async def ipv4_checksum_wraps(dut):
    """Rewrites whose checksum comes out as 0x0000, and inputs of 0x0000 and 0xFFFF."""
    rng = random.Random(SEED + 1)
    for k in range(400):
        l3off = rng.choice([14, 18, 22])
        tos = (rng.randrange(64) << 2) | rng.choice([ECT0, ECT1])
        # the rewritten header sums to 0xFFFF, so its checksum is 0x0000
        header = with_sum_ffff(rng, 5, tos, tos | 3)
        cell = cell_with(rng, l3off, header)
        out = await apply(dut, cell, 1, l3off, 1)
        if check_ipv4(cell, out, l3off, 5, True, f'zero result {k}') != 0x0000:
            raise AssertionError(f'case {k}: the constructed result is not 0x0000')
        # the input checksum is 0x0000, so ~HC is 0xFFFF
        header = with_sum_ffff(rng, 5, tos, tos)
        if header[10] | header[11]:
            raise AssertionError('the constructed input checksum is not 0x0000')
        cell = cell_with(rng, l3off, header)
        out = await apply(dut, cell, 1, l3off, 1)
        check_ipv4(cell, out, l3off, 5, True, f'zero input {k}')
        # the same header carrying 0xFFFF, the other form of zero, still verifies
        header[10] = header[11] = 0xFF
        if not verifies(header):
            raise AssertionError('the 0xFFFF input does not verify')
        cell = cell_with(rng, l3off, header)
        out = await apply(dut, cell, 1, l3off, 1)
        check_ipv4(cell, out, l3off, 5, True, f'0xffff input {k}')


@cocotb.test()
async def ipv6_and_passthrough(dut):
    """IPv6 traffic class ECN, and no change for not-ECT, CE, unmarked or non-IP."""
    rng = random.Random(SEED + 2)
    for k in range(2000):
        l3off = rng.choice([14, 18, 22])
        tc = rng.randrange(256)
        header = bytearray(rng.randrange(256) for _ in range(40))
        header[0] = 0x60 | (tc >> 4)
        header[1] = ((tc & 0xF) << 4) | (header[1] & 0xF)
        cell = cell_with(rng, l3off, header)
        ipv = rng.choice([0, 2, 2, 2, 3])
        mark = rng.randrange(4) != 0
        out = await apply(dut, cell, ipv, l3off, int(mark))
        want = bytearray(cell)
        if ipv == 2 and mark and (tc & 3) in (ECT0, ECT1):
            want[l3off + 1] |= 0x30
        if out != want:
            raise AssertionError(f'case {k}: IPv6 rewrite differs')


def rfc1624_eqn3(csum, old_word, new_word):
    """HC' = ~(~HC + ~m + m') in ones' complement, without normalising the result."""
    return (~ones_sum([(~csum) & 0xFFFF, (~old_word) & 0xFFFF, new_word])) & 0xFFFF


@cocotb.test()
async def ipv4_checksum_equation(dut):
    """The rewritten checksum equals the incremental equation word for word, at the ends of its range too."""
    rng = random.Random(SEED + 3)
    values = list(range(8)) + list(range(0xFFF8, 0x10000)) + [rng.randrange(0x10000) for _ in range(1500)]
    for k, csum in enumerate(values):
        for ecn in (ECT0, ECT1):
            l3off = rng.choice([14, 18, 22])
            header = bytearray(rng.randrange(256) for _ in range(20))
            header[0] = 0x45
            header[1] = (rng.randrange(64) << 2) | ecn
            header[10], header[11] = csum >> 8, csum & 0xFF
            cell = cell_with(rng, l3off, header)
            out = await apply(dut, cell, 1, l3off, 1)
            old_word = (header[0] << 8) | header[1]
            want = rfc1624_eqn3(csum, old_word, old_word | 3)
            got = (out[l3off + 10] << 8) | out[l3off + 11]
            if got != want:
                raise AssertionError(f'case {k}: checksum {csum:#06x} ECN {ecn}: got {got:#06x}, equation {want:#06x}')
            if out[l3off + 1] != header[1] | 3:
                raise AssertionError(f'case {k}: TOS not rewritten to CE')
