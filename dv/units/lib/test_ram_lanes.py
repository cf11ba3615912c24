import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lib_bench import start_clock

# rows of the register-file tiles under SYNTHESIS
TILE_DEPTH = 64
CYCLES = 4000
FULL_RATE_CYCLES = 4000
HOLD_CYCLES = 8


class LaneMemory:
    """Expected words, lane by lane. A lane never written is None and is not
    checked, because the wrapper gives no value for it."""

    def __init__(self, lanes, lane_width):
        self.lanes = lanes
        self.lane_width = lane_width
        self.words = {}

    def split(self, word):
        mask = (1 << self.lane_width) - 1
        return [(word >> (lane * self.lane_width)) & mask for lane in range(self.lanes)]

    def write(self, address, lane_mask, data):
        word = self.words.setdefault(address, [None] * self.lanes)
        for lane, value in enumerate(self.split(data)):
            if lane_mask >> lane & 1:
                word[lane] = value

    def read(self, address):
        return list(self.words.get(address, [None] * self.lanes))


def geometry(dut):
    return int(dut.DEPTH.value), int(dut.LANES.value), int(dut.LANE_W.value)


def random_lanes(lanes):
    """A whole word, one lane or any other non-empty set of lanes."""
    choice = random.random()
    if choice < 0.25:
        return (1 << lanes) - 1
    if choice < 0.5:
        return 1 << random.randrange(lanes)
    return random.randrange(1, 1 << lanes)


def check(dut, memory, expected, where):
    """Compares the known lanes of rd_data and returns True if any was known.
    The other lanes may hold x in a four-state simulator."""
    bits = str(dut.rd_data.value)
    known = False
    for lane, value in enumerate(expected):
        if value is None:
            continue
        known = True
        high = len(bits) - lane * memory.lane_width
        got = bits[high - memory.lane_width:high]
        assert set(got) <= {"0", "1"}, f"{where}: lane {lane} of rd_data is {got}"
        assert int(got, 2) == value, (
            f"{where}: lane {lane} of rd_data is {int(got, 2):#x}, expected {value:#x}")
    return known


async def start_idle(dut):
    start_clock(dut)
    dut.scan_en.value = 0
    dut.wr_en.value = 0
    dut.rd_en.value = 0
    dut.wr_addr.value = 0
    dut.rd_addr.value = 0
    dut.wr_lanes.value = 0
    dut.wr_data.value = 0
    await Timer(10, unit="ns")
    await RisingEdge(dut.clk)


async def fill(dut, memory, addresses):
    depth, lanes, lane_width = geometry(dut)
    dut.wr_en.value = 1
    dut.wr_lanes.value = (1 << lanes) - 1
    for address in addresses:
        data = random.getrandbits(lanes * lane_width)
        dut.wr_addr.value = address
        dut.wr_data.value = data
        memory.write(address, (1 << lanes) - 1, data)
        await RisingEdge(dut.clk)
    dut.wr_en.value = 0
    dut.wr_lanes.value = 0


def working_set(depth):
    """A few offsets in every tile row, the row edges among them, so that
    reads find written words in every row."""
    offsets = {0, 1, TILE_DEPTH - 2, TILE_DEPTH - 1}
    offsets |= {random.randrange(TILE_DEPTH) for _ in range(4)}
    return sorted(row + offset for row in range(0, depth, TILE_DEPTH) for offset in offsets
                  if row + offset < depth)


def read_address(depth, addresses, wr_addr):
    """The written address, its offset in another tile row or any address."""
    choice = random.random()
    if choice < 0.35:
        return wr_addr
    if choice < 0.6:
        others = [address for address in addresses
                  if address % TILE_DEPTH == wr_addr % TILE_DEPTH and address != wr_addr]
        if others:
            return random.choice(others)
    if choice < 0.95:
        return random.choice(addresses)
    return random.randrange(depth)


@cocotb.test()
async def random_lanes_against_dictionary(dut):
    depth, lanes, lane_width = geometry(dut)
    memory = LaneMemory(lanes, lane_width)
    await start_idle(dut)
    await fill(dut, memory, range(depth))

    # random traffic, a third of reads on the written address
    expected = None
    collisions = 0
    held = 0
    partial = 0
    for cycle in range(CYCLES):
        wr_en = int(random.random() < 0.6)
        rd_en = int(random.random() < 0.6)
        wr_addr = random.randrange(depth)
        rd_addr = wr_addr if random.random() < 0.33 else random.randrange(depth)
        wr_lanes = random_lanes(lanes)
        wr_data = random.getrandbits(lanes * lane_width)
        dut.wr_en.value = wr_en
        dut.wr_addr.value = wr_addr
        dut.wr_lanes.value = wr_lanes
        dut.wr_data.value = wr_data
        dut.rd_en.value = rd_en
        dut.rd_addr.value = rd_addr

        await FallingEdge(dut.clk)
        if expected is not None:
            check(dut, memory, expected, f"cycle {cycle}")
            held += not rd_en
        if rd_en:
            expected = memory.read(rd_addr)
            collisions += wr_en and rd_addr == wr_addr
        if wr_en:
            memory.write(wr_addr, wr_lanes, wr_data)
            partial += wr_lanes != (1 << lanes) - 1
        await RisingEdge(dut.clk)

    dut._log.info("%d read-write collisions, %d held cycles, %d partial writes",
                  collisions, held, partial)
    assert collisions > 0
    assert held > 0
    assert partial > 0


@cocotb.test()
async def one_lane_leaves_others(dut):
    depth, lanes, lane_width = geometry(dut)
    memory = LaneMemory(lanes, lane_width)
    await start_idle(dut)

    addresses = sorted({0, depth - 1} | {random.randrange(depth) for _ in range(6)}
                       | {row + TILE_DEPTH - 1 for row in range(0, depth, TILE_DEPTH)
                          if row + TILE_DEPTH - 1 < depth})
    await fill(dut, memory, addresses)

    # Every lane of wr_data carries new bits, so a lane written by mistake
    # shows in the read that follows.
    checked = 0
    for address in addresses:
        for lane in range(lanes):
            data = random.getrandbits(lanes * lane_width)
            dut.wr_en.value = 1
            dut.wr_addr.value = address
            dut.wr_lanes.value = 1 << lane
            dut.wr_data.value = data
            memory.write(address, 1 << lane, data)
            await RisingEdge(dut.clk)

            dut.wr_en.value = 0
            dut.wr_lanes.value = 0
            dut.rd_en.value = 1
            dut.rd_addr.value = address
            await RisingEdge(dut.clk)

            dut.rd_en.value = 0
            await FallingEdge(dut.clk)
            check(dut, memory, memory.read(address), f"address {address} lane {lane}")
            checked += 1
            await RisingEdge(dut.clk)

    dut._log.info("%d single-lane writes read back", checked)
    assert checked == len(addresses) * lanes


@cocotb.test()
async def read_held_without_enable(dut):
    depth, lanes, lane_width = geometry(dut)
    memory = LaneMemory(lanes, lane_width)
    await start_idle(dut)

    addresses = working_set(depth)
    await fill(dut, memory, addresses)

    # Writes go on while the output holds, to the held address among others,
    # and must not reach rd_data before the next read.
    for address in addresses:
        dut.rd_en.value = 1
        dut.rd_addr.value = address
        await RisingEdge(dut.clk)
        expected = memory.read(address)

        dut.rd_en.value = 0
        dut.rd_addr.value = random.randrange(depth)
        for cycle in range(HOLD_CYCLES):
            wr_addr = address if cycle % 2 == 0 else random.choice(addresses)
            wr_lanes = random_lanes(lanes)
            wr_data = random.getrandbits(lanes * lane_width)
            dut.wr_en.value = 1
            dut.wr_addr.value = wr_addr
            dut.wr_lanes.value = wr_lanes
            dut.wr_data.value = wr_data
            await FallingEdge(dut.clk)
            check(dut, memory, expected, f"address {address} hold cycle {cycle}")
            memory.write(wr_addr, wr_lanes, wr_data)
            await RisingEdge(dut.clk)

        dut.wr_en.value = 0
        dut.wr_lanes.value = 0
        dut.rd_en.value = 1
        dut.rd_addr.value = address
        await RisingEdge(dut.clk)
        dut.rd_en.value = 0
        await FallingEdge(dut.clk)
        check(dut, memory, memory.read(address), f"address {address} after the hold")
        await RisingEdge(dut.clk)


@cocotb.test()
async def full_rate_against_dictionary(dut):
    depth, lanes, lane_width = geometry(dut)
    memory = LaneMemory(lanes, lane_width)
    await start_idle(dut)

    addresses = working_set(depth)
    expected = None
    checked = 0
    collisions = 0
    other_row = 0
    for cycle in range(FULL_RATE_CYCLES):
        wr_addr = random.choice(addresses)
        rd_addr = read_address(depth, addresses, wr_addr)
        wr_lanes = random_lanes(lanes)
        wr_data = random.getrandbits(lanes * lane_width)
        dut.wr_en.value = 1
        dut.wr_addr.value = wr_addr
        dut.wr_lanes.value = wr_lanes
        dut.wr_data.value = wr_data
        dut.rd_en.value = 1
        dut.rd_addr.value = rd_addr

        await FallingEdge(dut.clk)
        if expected is not None:
            checked += check(dut, memory, expected, f"cycle {cycle}")
        expected = memory.read(rd_addr)
        if any(value is not None for value in expected):
            collisions += rd_addr == wr_addr
            other_row += rd_addr != wr_addr and rd_addr % TILE_DEPTH == wr_addr % TILE_DEPTH
        memory.write(wr_addr, wr_lanes, wr_data)
        await RisingEdge(dut.clk)

    dut._log.info("%d reads checked, %d on the written address, %d on its offset in another row",
                  checked, collisions, other_row)
    assert checked > FULL_RATE_CYCLES // 2
    assert collisions > FULL_RATE_CYCLES // 5
    if depth > TILE_DEPTH:
        assert other_row > FULL_RATE_CYCLES // 10
