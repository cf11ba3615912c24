import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from csr_bench import CLOCK_PERIOD_PS, RESP_OKAY, RESP_SLVERR, CsrBench, PORT_EVENT_WIDTHS
from csr_map import (
    PRIOS,
    cfg_fields,
    drop_counter_addr,
    global_counter_addr,
    port_base,
    port_counter_addr,
    register_map,
    unmapped,
)

COMMIT = 0x018
INT_STATUS = 0x00C
INT_ENABLE = 0x010
TICK_DIV = 0x014
QP_INDEX = 0x060
QP_DATA_LO = 0x064
QP_DATA_HI = 0x068
QP_CMD = 0x06C
TIME_US = 0x070
GLOBAL_COUNTERS = 10
PORT_COUNTERS = 30
# counter index of each event bit; the ingress overflow event, last in its group, is counter 16, the
# admission overrun event counter 17, the pause reception events follow from 18, and the carve admission and miss
# events are counters 28 and 29
EVENT_INDEX = {"ig_ev": (0, 1, 2, 3, 4, 16), "ic_ev": (5, 6, 7), "ad_ev": tuple(range(8, 14)), "pf_ev": (14, 15),
               "ad_overrun_ev": (17,), "ig_pause_valid": (18,), "ig_ctrl_ev": (19,),
               "pr_ev_xoff": tuple(range(20, 28)), "ad_carve_ev": (28, 29)}
REASONS = 4


def width_of(mask):
    return mask.bit_length()


async def start(dut):
    bench = CsrBench(dut)
    await bench.start()
    return bench


def status_expected(dut):
    return (
        int(dut.qc_init_done.value)
        | (int(dut.cs_qstopped.value) << 1)
        | (int(dut.bf_bank_awake.value) << 8)
        | (int(dut.lk_bank_live.value) << 16)
    )


@cocotb.test()
async def reset_values(dut):
    bench = await start(dut)
    for reg in register_map(bench.num_ports):
        value = await bench.read_ok(reg.addr)
        if reg.name == "STATUS":
            assert value == status_expected(dut), f"STATUS {value:#x}"
        elif reg.name == "BUF_USED":
            assert value == int(dut.lk_used_cells.value)
        elif reg.name == "CHARGED":
            assert value == int(dut.ad_charged.value)
        elif reg.reset is not None:
            assert value == reg.reset, f"{reg.name} at {reg.addr:#06x} resets to {value:#x}, expected {reg.reset:#x}"
    first = await bench.read_ok(TIME_US)
    await bench.wait(2 * 333 + 10)
    second = await bench.read_ok(TIME_US)
    assert second - first in (2, 3), f"TIME_US went from {first} to {second} in two microseconds"


@cocotb.test()
async def access_types(dut):
    bench = await start(dut)
    for reg in register_map(bench.num_ports):
        if reg.kind == "CMD":
            continue
        before = await bench.read_ok(reg.addr)
        await bench.write_ok(reg.addr, 0xFFFFFFFF)
        after = await bench.read_ok(reg.addr)
        if reg.kind == "RW":
            want = reg.stored(0xFFFFFFFF)
            assert after == want, f"{reg.name}: all ones read back as {after:#x}, expected {want:#x}"
            await bench.write_ok(reg.addr, 0)
            assert await bench.read_ok(reg.addr) == reg.stored(0), f"{reg.name}: zero not stored as expected"
        elif reg.kind in ("W1C", "WO"):
            assert after == 0, f"{reg.name} reads {after:#x}"
        elif reg.name not in ("TIME_US", "STATUS"):
            assert after == before, f"{reg.name} is read only but changed to {after:#x}"

    # byte strobes write only their lanes
    addr = port_base(0) + 0x10
    await bench.write_ok(addr, 0x00FAC688)
    await bench.write_ok(addr + 1, 0x5A, length=1)
    assert await bench.read_ok(addr) == 0x00FA5A88
    await bench.write_ok(addr + 2, 0x3C21, length=2)
    assert await bench.read_ok(addr) == 0x00215A88
    assert await bench.read_ok(QP_CMD) == 0


@cocotb.test()
async def unmapped_slverr(dut):
    bench = await start(dut)
    for addr in unmapped(bench.num_ports):
        value, resp = await bench.read(addr)
        assert resp == RESP_SLVERR, f"read {addr:#06x}: response {resp}"
        assert value == 0, f"read {addr:#06x}: data {value:#x} with SLVERR"
        resp = await bench.write(addr, 0xFFFFFFFF)
        assert resp == RESP_SLVERR, f"write {addr:#06x}: response {resp}"
    for reg in register_map(bench.num_ports):
        if reg.reset is not None and reg.kind == "RW":
            assert await bench.read_ok(reg.addr) == reg.reset, f"{reg.name} changed by an unmapped write"


@cocotb.test()
async def outputs_follow_registers(dut):
    bench = await start(dut)
    regs = [reg for reg in register_map(bench.num_ports) if reg.kind == "RW"]
    values = {}
    for reg in regs:
        values[reg.name] = reg.stored(random.getrandbits(32))
        await bench.write_ok(reg.addr, values[reg.name])
    await bench.wait(2)

    # unshadowed registers act at once, shadowed ones wait for COMMIT
    for reg in regs:
        if reg.output:
            got = bench.output(reg.output, reg.lsb, width_of(reg.mask))
            want = reg.reset if reg.shadowed else values[reg.name]
            assert got == want, f"{reg.name} drives {reg.output} = {got:#x}, expected {want:#x}"
    await bench.write_ok(COMMIT, 1)
    await bench.wait(2)
    for reg in regs:
        if reg.output:
            got = bench.output(reg.output, reg.lsb, width_of(reg.mask))
            assert got == values[reg.name], f"{reg.name} drives {reg.output} = {got:#x} after COMMIT"
        if reg.name.endswith("_CFG_TRUST"):
            port = int(reg.name[1 : reg.name.index("_")])
            for name, (lsb, width, want) in cfg_fields(port, values[reg.name]).items():
                assert bench.output(name, lsb, width) == want, f"{name} of port {port}"
        if reg.name == "CTRL":
            value = values[reg.name]
            assert bench.output("cs_port_en", 0, bench.num_ports) == value & ((1 << bench.num_ports) - 1)
            assert bench.output("cs_sleep_en", 0, 1) == (value >> 8) & 1
        assert await bench.read_ok(reg.addr) == values[reg.name], f"{reg.name} reads back"

    # a COMMIT write with bit 0 clear changes nothing
    await bench.write_ok(regs[-1].addr, 0)
    await bench.write_ok(COMMIT, 0xFFFFFFFE)
    await bench.wait(2)
    assert bench.output(regs[-1].output, regs[-1].lsb, 16) == values[regs[-1].name]


# cycles from the rise of the COMMIT write response to the change of each
# group of active outputs: the next floor, the set read in stage 1 of
# admission, and the shared pool read in stage 2
COMMIT_NEXT = 0
COMMIT_STAGE1 = 1
COMMIT_POOL = 2


@cocotb.test()
async def commit_atomic(dut):
    bench = await start(dut)
    shadowed = [reg for reg in register_map(bench.num_ports) if reg.shadowed]
    outputs = sorted({reg.output for reg in shadowed})
    bench.watch = outputs + ["cs_floor_next", "s_axil_bvalid"]
    bench.samples = {}
    new = {}
    for reg in shadowed:
        new[reg.name] = (reg.reset ^ random.getrandbits(16) ^ 1) & reg.mask
        await bench.write_ok(reg.addr, new[reg.name])
    for name in outputs + ["cs_floor_next"]:
        assert len(set(bench.samples[name])) == 1, f"{name} moved before COMMIT"
    mark = len(bench.samples["s_axil_bvalid"])
    await bench.write_ok(COMMIT, 1)
    await bench.wait(4)
    bvalid = bench.samples["s_axil_bvalid"]
    rise = next(i for i in range(mark, len(bvalid)) if bvalid[i] and not bvalid[i - 1])
    changes = {}
    for name in outputs + ["cs_floor_next"]:
        trace = bench.samples[name]
        steps = [i for i in range(1, len(trace)) if trace[i] != trace[i - 1]]
        assert len(steps) == 1, f"{name} changed {len(steps)} times"
        changes[name] = steps[0] - rise
    want = {name: COMMIT_STAGE1 for name in outputs}
    want["cs_shared_pool"] = COMMIT_POOL
    want["cs_floor_next"] = COMMIT_NEXT
    assert changes == want, f"cycles after the write response: {changes}, expected {want}"
    assert bench.output("cs_floor_next", 0, 15 * bench.nq) == bench.output("cs_floor", 0, 15 * bench.nq)
    for reg in shadowed:
        assert bench.output(reg.output, reg.lsb, width_of(reg.mask)) == new[reg.name], reg.name


async def check_all_counters(bench, expected_port, expected_global):
    for port in range(bench.num_ports):
        for index in range(PORT_COUNTERS):
            got = await bench.read64(port_counter_addr(port, index))
            assert got == expected_port[port][index], f"port {port} counter {index}: {got}"
    for index in range(GLOBAL_COUNTERS):
        got = await bench.read64(global_counter_addr(index))
        assert got == expected_global[index], f"global counter {index}: {got}"


@cocotb.test()
async def counters_count_their_events(dut):
    bench = await start(dut)
    dut_events = {}
    expected_port = [[0] * PORT_COUNTERS for _ in range(bench.num_ports)]
    expected_global = [0] * GLOBAL_COUNTERS
    for name, width in PORT_EVENT_WIDTHS.items():
        for port in range(bench.num_ports):
            for bit in range(width):
                index = EVENT_INDEX[name][bit]
                count = 1 + (port * PORT_COUNTERS + index) % 5
                for _ in range(count):
                    await bench.pulse(name, 1 << (port * width + bit))
                expected_port[port][index] += count
    globals_ = [("sc_ev_host_pkt", 1, 0), ("ad_gev", 4, 1), ("bf_ev_ecc_corr", 1, 5), ("bf_ev_ecc_uncorr", 1, 6),
                ("bf_wr_nofree", 1, 7), ("pf_ev_storm", 1, 8)]
    for name, width, first in globals_:
        for bit in range(width):
            count = 2 + first + bit
            for _ in range(count):
                await bench.pulse(name, 1 << bit)
            expected_global[first + bit] += count
    # DROP_OVERRUN is the last admission event bit
    for _ in range(3):
        await bench.pulse("ad_gev", 1 << 4)
    expected_global[9] += 3

    # all events of a vector in one cycle
    await bench.pulse("ig_ev", (1 << (6 * bench.num_ports)) - 1)
    for port in range(bench.num_ports):
        for index in EVENT_INDEX["ig_ev"]:
            expected_port[port][index] += 1
    del dut_events
    await check_all_counters(bench, expected_port, expected_global)


@cocotb.test()
async def overrun_counted_by_port(dut):
    """Overrun drops of two ports land in their own DROP_OVERRUN and add up to the global one."""
    bench = await start(dut)
    expected_port = [[0] * PORT_COUNTERS for _ in range(bench.num_ports)]
    expected_global = [0] * GLOBAL_COUNTERS
    first, last = 0, bench.num_ports - 1
    # in KP1 both are port 0
    for count, port in ((5, first), (3, last)):
        for _ in range(count):
            await FallingEdge(dut.clk)
            dut.ad_overrun_ev.value = 1 << port
            dut.ad_gev.value = 1 << 4
            await FallingEdge(dut.clk)
            dut.ad_overrun_ev.value = 0
            dut.ad_gev.value = 0
        expected_port[port][17] += count
        expected_global[9] += count
    await check_all_counters(bench, expected_port, expected_global)
    by_port = [await bench.read64(port_counter_addr(port, 17)) for port in range(bench.num_ports)]
    total = await bench.read64(global_counter_addr(9))
    assert sum(by_port) == total == 8, f"DROP_OVERRUN by port {by_port}, global {total}"


@cocotb.test()
async def counter_read_across_carry(dut):
    bench = await start(dut)
    port = bench.num_ports - 1
    index = 9
    counter = bench.dut.u_stats.g_port_counter[port * PORT_COUNTERS + index].u_counter.count_q
    addr = port_counter_addr(port, index)
    await FallingEdge(dut.clk)
    counter.value = 0x0000_0007_FFFF_FFFE
    await bench.wait(1)
    assert await bench.read64(addr) == 0x0000_0007_FFFF_FFFE

    # the high word read after the carry is the one latched with the low word
    low = await bench.read_ok(addr)
    await bench.pulse("ad_ev", 1 << (port * 6 + 1))
    await bench.pulse("ad_ev", 1 << (port * 6 + 1))
    high = await bench.read_ok(addr + 4)
    assert (high << 32) | low == 0x0000_0007_FFFF_FFFE
    assert await bench.read64(addr) == 0x0000_0008_0000_0000

    # a high read of another counter returns the same holding register
    await bench.read_ok(addr)
    assert await bench.read_ok(global_counter_addr(0) + 4) == 8

    # wrap at 2^64
    await FallingEdge(dut.clk)
    counter.value = (1 << 64) - 1
    await bench.pulse("ad_ev", 1 << (port * 6 + 1))
    assert await bench.read64(addr) == 0

    # a global counter across the carry
    gcounter = bench.dut.u_stats.g_global_counter[8].u_counter.count_q
    await FallingEdge(dut.clk)
    gcounter.value = 0xFFFF_FFFF
    low = await bench.read_ok(global_counter_addr(8))
    await bench.pulse("pf_ev_storm", 1)
    assert await bench.read_ok(global_counter_addr(8) + 4) == 0 and low == 0xFFFF_FFFF
    assert await bench.read64(global_counter_addr(8)) == 1 << 32


@cocotb.test()
async def counter_value_every_cycle_across_carry(dut):
    """The counter steps by exactly the cycle's event across the 32-bit carry and the 64-bit wrap, and a
    64-bit read started at any offset from the carrying event returns the value before or after it."""
    bench = await start(dut)
    port = bench.num_ports - 1
    bit = 1 << (port * 6 + 1)
    unit = bench.dut.u_stats.g_port_counter[port * PORT_COUNTERS + 9].u_counter
    value = unit._id("value", extended=False)
    rng = random.Random(23)
    patterns = [[1] * 6, [1, 0] * 4, [0, 1, 1, 0, 1]] + [[rng.randint(0, 1) for _ in range(10)] for _ in range(6)]
    for preset in (0x0000_0003_FFFF_FFFD, (1 << 64) - 3):
        for pattern in patterns:
            await FallingEdge(dut.clk)
            unit.count_q.value = preset
            await bench.wait(2)
            seen = []
            for event in pattern + [0] * 3:
                dut.ad_ev.value = bit if event else 0
                await RisingEdge(dut.clk)
                await ReadOnly()
                seen.append(int(value.value))
                await FallingEdge(dut.clk)
            dut.ad_ev.value = 0
            steps = [(later - earlier) % (1 << 64) for earlier, later in zip([preset] + seen, seen)]
            assert any(steps[lag:lag + len(pattern)] == pattern for lag in range(3)) and sum(steps) == sum(pattern), \
                f"preset {preset:#x}, events {pattern}: values {[hex(v) for v in seen]}"

    addr = port_counter_addr(port, 9)
    before = 0x0000_0005_FFFF_FFFF

    async def event_after(cycles):
        await bench.wait(cycles)
        await bench.pulse("ad_ev", bit)

    for offset in range(10):
        await FallingEdge(dut.clk)
        unit.count_q.value = before
        await bench.wait(2)
        cocotb.start_soon(event_after(offset))
        read = await bench.read64(addr)
        assert read in (before, before + 1), f"event {offset} cycles into the read: {read:#x}"
        await bench.wait(12)
        assert await bench.read64(addr) == before + 1


@cocotb.test()
async def drop_counters(dut):
    bench = await start(dut)
    expected = [[0] * REASONS for _ in range(bench.nq)]

    async def drive(events):
        for event in events:
            await FallingEdge(dut.clk)
            if event is None:
                dut.ad_drop_valid.value = 0
                continue
            qid, reason = event
            dut.ad_drop_valid.value = 1
            dut.ad_drop_qid.value = qid
            dut.ad_drop_reason.value = reason
            expected[qid][reason] += 1
        await FallingEdge(dut.clk)
        dut.ad_drop_valid.value = 0

    # back to back on one counter, alternating pairs, then a random stream at one event a cycle
    await drive([(3 % bench.nq, 1)] * 20)
    await drive([(0, 0), (0, 0), (bench.nq - 1, 3), (0, 0), (bench.nq - 1, 3)] * 6)
    # the random stream has a stretch of one event every cycle
    stream = []
    for step in range(1500):
        if random.random() < 0.85 or 600 <= step < 900:
            stream.append((random.randrange(bench.nq), random.randrange(REASONS)))
        else:
            stream.append(None)

    # register reads of the counters run while the stream is going
    driver = cocotb.start_soon(drive(stream))
    reads = 0
    while not driver.done():
        qid = random.randrange(bench.nq)
        reason = random.randrange(REASONS)
        before = expected[qid][reason]
        value = await bench.read64(drop_counter_addr(qid, reason))
        after = expected[qid][reason]
        assert before - 4 <= value <= after, f"drop counter {qid}/{reason} read {value} between {before} and {after}"
        reads += 1
    await driver
    await bench.wait(10)
    assert reads > 20
    for qid in range(bench.nq):
        for reason in range(REASONS):
            got = await bench.read64(drop_counter_addr(qid, reason))
            assert got == expected[qid][reason], f"drop counter {qid}/{reason}: {got}, expected {expected[qid][reason]}"


def set_drop_counter(dut, qid, reason, value):
    """Both copies of the counter memory, the one the events update and the one register reads see."""
    for ram in (dut.u_drop.u_ram, dut.u_drop.u_read_ram):
        ram.mem[qid * REASONS + reason].value = value


async def drive_drops(dut, events):
    for qid, reason in events:
        await FallingEdge(dut.clk)
        dut.ad_drop_valid.value = 1
        dut.ad_drop_qid.value = qid
        dut.ad_drop_reason.value = reason
    await FallingEdge(dut.clk)
    dut.ad_drop_valid.value = 0


@cocotb.test()
async def drop_counter_carries(dut):
    bench = await start(dut)
    last = bench.nq - 1
    starts = {
        (0, 0): 0xFFFE,
        (0, 1): 0xFFFF_FFFD,
        (1, 2): 0xFFFF_FFFF_FFFC,
        (last, 3): (1 << 64) - 3,
        (last, 0): 0x1234_FFFF_0000_FFFE,
        (last, 1): 0xFFFF_0000_FFFF_FFFE,
        (2, 3): 0x7FFF_FFFF_FFFF_FFFF,
    }
    await FallingEdge(dut.clk)
    for (qid, reason), value in starts.items():
        set_drop_counter(dut, qid, reason, value)
    await bench.wait(2)
    expected = dict(starts)

    # back to back on each counter, then alternating so the count comes in turn from the forward and the memory
    for key in starts:
        await drive_drops(dut, [key] * 5)
        expected[key] += 5
    keys = list(starts)
    pairs = []
    for first, second in zip(keys, keys[1:] + keys[:1]):
        pairs += [first, second, first, first, second]
        expected[first] += 3
        expected[second] += 2
    await drive_drops(dut, pairs)
    await bench.wait(10)
    for (qid, reason), value in expected.items():
        got = await bench.read64(drop_counter_addr(qid, reason))
        want = value % (1 << 64)
        assert got == want, f"drop counter {qid}/{reason}: {got:#x}, expected {want:#x}"

    # the high word read after the carry is the one latched with the low word
    key = (0, 1)
    addr = drop_counter_addr(*key)
    await FallingEdge(dut.clk)
    set_drop_counter(dut, *key, 0x0000_0005_FFFF_FFFF)
    await bench.wait(2)
    low = await bench.read_ok(addr)
    await drive_drops(dut, [key] * 3)
    await bench.wait(4)
    high = await bench.read_ok(addr + 4)
    assert (high << 32) | low == 0x0000_0005_FFFF_FFFF
    assert await bench.read64(addr) == 0x0000_0006_0000_0002


@cocotb.test()
async def drop_counter_hammer(dut):
    bench = await start(dut)
    qid = bench.nq - 1
    reason = 2
    addr = drop_counter_addr(qid, reason)
    first = (1 << 32) - 8
    cycles = 3000
    await FallingEdge(dut.clk)
    set_drop_counter(dut, qid, reason, first)
    await bench.wait(2)

    # one event every cycle on the counter while its register is read without a pause
    driven = [0]

    async def hammer():
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            dut.ad_drop_valid.value = 1
            dut.ad_drop_qid.value = qid
            dut.ad_drop_reason.value = reason
            driven[0] += 1
        await FallingEdge(dut.clk)
        dut.ad_drop_valid.value = 0

    driver = cocotb.start_soon(hammer())
    reads = []
    previous = first
    while not driver.done():
        before = driven[0]
        value = await bench.read64(addr)
        after = driven[0]
        assert first + before - 4 <= value <= first + after, (
            f"read {value:#x} outside {first + before - 4:#x}..{first + after:#x}")
        assert value >= previous, f"read {value:#x} after {previous:#x}"
        previous = value
        reads.append((before, after, value))
    await driver
    await bench.wait(10)
    assert len(reads) >= 2
    dut._log.info("%d reads ran into the stream, the first %s", len(reads), reads[:3])
    got = await bench.read64(addr)
    assert got == first + cycles, f"count {got:#x}, expected {first + cycles:#x}"


@cocotb.test()
async def drop_counter_read_bound(dut):
    """A drop event every cycle on random counters; every register read of a drop counter returns within
    16 cycles of its address being accepted, with a count between the events driven before the accept and
    those driven before the data."""
    bench = await start(dut)
    rng = random.Random(23)
    cycles = 4000
    bound = 16
    expected = [[0] * REASONS for _ in range(bench.nq)]
    hot = (bench.nq - 1, 1)
    history = {}

    async def hammer():
        for step in range(cycles):
            await FallingEdge(dut.clk)
            qid, reason = hot if step % 3 else (rng.randrange(bench.nq), rng.randrange(REASONS))
            dut.ad_drop_valid.value = 1
            dut.ad_drop_qid.value = qid
            dut.ad_drop_reason.value = reason
            expected[qid][reason] += 1
            history.setdefault((qid, reason), []).append(bench.cycle)
        await FallingEdge(dut.clk)
        dut.ad_drop_valid.value = 0

    # address accept and read data, in cycles of the bench
    accepts, returns, watcher = bench.watch_reads()
    driver = cocotb.start_soon(hammer())
    await bench.wait(5)
    checked = 0
    while not driver.done():
        key = hot if checked % 2 else (rng.randrange(bench.nq), rng.randrange(REASONS))
        addr = drop_counter_addr(*key)
        first = len(accepts)
        value = await bench.read_ok(addr)
        accept = accepts[first]
        returned = returns[first]
        assert returned - accept <= bound, f"read of {addr:#x} took {returned - accept} cycles"

        # the count before or after each event that meets the read, none lost
        events = history.get(key, [])
        low = sum(1 for cycle in events if cycle < accept - 4)
        high = sum(1 for cycle in events if cycle <= returned)
        assert low <= value <= high, f"drop counter {key} read {value} outside {low}..{high}"
        checked += 1
    await driver
    watcher.kill()
    await bench.wait(10)
    assert checked > 100, f"only {checked} reads ran into the stream"
    assert len(accepts) == len(returns)
    for qid in range(bench.nq):
        for reason in range(REASONS):
            got = await bench.read64(drop_counter_addr(qid, reason))
            assert got == expected[qid][reason], f"drop counter {qid}/{reason}: {got}, expected {expected[qid][reason]}"


@cocotb.test()
async def interrupts(dut):
    bench = await start(dut)
    last_stuck = 1 << (bench.nq - 1)
    causes = [("ad_int_lossless", 1), ("ad_gev", 1 << 2), ("bf_ev_ecc_uncorr", 1), ("bf_wr_nofree", 1),
              ("pf_ev_storm", 1), ("lk_int_parity", 1), ("pr_stuck", last_stuck)]
    for bit, (name, value) in enumerate(causes):
        await bench.pulse(name, value)
        await bench.wait(2)
        assert await bench.read_ok(INT_STATUS) == 1 << bit, f"cause {bit} from {name}"
        assert not any(bench.irq_trace[-5:]), "irq with the cause disabled"
        await bench.write_ok(INT_ENABLE, 1 << bit)
        await bench.wait(3)
        assert bench.irq_trace[-1] == 1, f"irq for cause {bit}"
        await bench.write_ok(INT_STATUS, 0xFFFFFFFF ^ (1 << bit))
        assert await bench.read_ok(INT_STATUS) == 1 << bit, "a zero bit cleared a cause"
        await bench.write_ok(INT_STATUS, 1 << bit)
        assert await bench.read_ok(INT_STATUS) == 0
        await bench.wait(3)
        assert bench.irq_trace[-1] == 0
        await bench.write_ok(INT_ENABLE, 0)

    # other global events raise no cause
    for name in ("bf_ev_ecc_corr", "sc_ev_host_pkt"):
        await bench.pulse(name, 1)
    await bench.pulse("ad_gev", 0b1011)
    await bench.wait(2)
    assert await bench.read_ok(INT_STATUS) == 0

    # irq follows the enabled status one cycle later
    await bench.write_ok(INT_ENABLE, 0x7F)
    mark = len(bench.irq_trace)
    await FallingEdge(dut.clk)
    dut.pf_ev_storm.value = 1
    await FallingEdge(dut.clk)
    dut.pf_ev_storm.value = 0
    await bench.wait(4)
    trace = bench.irq_trace[mark:]
    assert trace.index(1) == 2, f"irq trace {trace}"


@cocotb.test()
async def microsecond_tick(dut):
    bench = await start(dut)
    await bench.write_ok(TICK_DIV, 20)
    await bench.wait(5)
    mark = len(bench.tick_cycles)
    await bench.wait(205)
    ticks = bench.tick_cycles[mark:]
    gaps = {b - a for a, b in zip(ticks, ticks[1:])}
    assert gaps == {20}, f"tick gaps {gaps}"
    first = await bench.read_ok(TIME_US)
    await bench.wait(200)
    second = await bench.read_ok(TIME_US)
    assert second - first in (10, 11)
    await bench.write_ok(TICK_DIV, 1)
    await bench.wait(10)
    assert bench.tick_cycles[-1] == bench.cycle and bench.tick_cycles[-5] == bench.cycle - 4


@cocotb.test()
async def qp_commands(dut):
    bench = await start(dut)
    bench.qp.ready_delay = 6
    bench.qp.response_delay = 9
    entry = 0x0123_4567_89AB_CDEF & ((1 << 64) - 1)
    await bench.write_ok(QP_INDEX, 0x5A5)
    await bench.write_ok(QP_DATA_LO, entry & 0xFFFFFFFF)
    await bench.write_ok(QP_DATA_HI, entry >> 32)
    await bench.write_ok(QP_CMD, 2)
    assert await bench.read_ok(QP_CMD) == 1, "QP_CMD not busy after a write command"

    # a command while busy is ignored, and so are writes to the entry buffer
    await bench.write_ok(QP_CMD, 1)
    await bench.write_ok(QP_DATA_LO, 0)
    await wait_qp_idle(bench)
    assert bench.qp.requests == [(1, 0x5A5, entry)]
    assert await bench.read_ok(QP_DATA_LO) == entry & 0xFFFFFFFF

    bench.qp.entries[0x00F] = 0xFEED_F00D_0000_1111
    await bench.write_ok(QP_INDEX, 0x00F)
    await bench.write_ok(QP_CMD, 1)
    await wait_qp_idle(bench)
    assert bench.qp.requests[-1][:2] == (0, 0x00F)
    assert await bench.read_ok(QP_DATA_LO) == 0x0000_1111
    assert await bench.read_ok(QP_DATA_HI) == 0xFEED_F00D

    # other command codes do nothing
    await bench.write_ok(QP_CMD, 3)
    await bench.write_ok(QP_CMD, 0)
    assert await bench.read_ok(QP_CMD) == 0
    assert len(bench.qp.requests) == 2


async def wait_qp_idle(bench, limit=100):
    for _ in range(limit):
        if not await bench.read_ok(QP_CMD):
            return
    raise AssertionError("QP_CMD stays busy")


async def stop(bench):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.qreqn.value = 0
    for _ in range(5):
        await FallingEdge(dut.clk)
    return int(dut.qacceptn.value), int(dut.qdeny.value)


async def release(bench):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.qreqn.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert int(dut.qacceptn.value) == 1 and int(dut.qdeny.value) == 0


@cocotb.test()
async def q_channel_accept_and_exit(dut):
    bench = await start(dut)
    assert int(dut.qactive.value) == 0
    accept_n, deny = await stop(bench)
    assert accept_n == 0 and deny == 0, "an idle block did not accept"
    assert int(dut.cs_qstopped.value) == 1 and int(dut.cs_rx_hold.value) == 1
    for ready in ("s_axil_awready", "s_axil_wready", "s_axil_arready"):
        assert int(getattr(dut, ready).value) == 0, f"{ready} high while stopped"

    # with the clock stopped, a register access or a credit return raises qactive
    await FallingEdge(dut.clk)
    bench.clock.stop()
    await Timer(30, unit="ns")
    for name, value in (("s_axil_arvalid", 1), ("s_axil_awvalid", 1), ("s_axil_wvalid", 1), ("cr_tvalid", 1),
                        ("mac_rx_tvalid", 1 << (bench.num_ports - 1))):
        getattr(dut, name).value = value
        await Timer(1, unit="ns")
        assert int(dut.qactive.value) == 1, f"qactive does not follow {name} without a clock"
        getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        assert int(dut.qactive.value) == 0
    bench.clock.start(start_high=False)

    # a read issued while stopped waits, then completes after the exit
    read = cocotb.start_soon(bench.read(0x000))
    await bench.wait(10)
    assert not read.done(), "a register read completed while stopped"
    assert int(dut.qactive.value) == 1
    await release(bench)
    value, resp = await read
    assert resp == RESP_OKAY and value == 0x4B500000 | bench.num_ports
    assert int(dut.cs_qstopped.value) == 0 and int(dut.cs_rx_hold.value) == 0


async def edges_until(dut, name, value, limit=10):
    for edge in range(1, limit + 1):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        if int(getattr(dut, name).value) == value:
            return edge
    raise AssertionError(f"{name} did not reach {value} within {limit} edges")


@cocotb.test()
async def q_channel_synchronizer(dut):
    """qreqn changes at any point of a cycle; the outputs answer at the third edge, after two synchronizer stages."""
    bench = await start(dut)
    rng = random.Random(17)
    period = CLOCK_PERIOD_PS
    for trial in range(24):
        await RisingEdge(dut.clk)
        await Timer(rng.randint(1, period - 1), unit="ps")
        dut.qreqn.value = 0
        deny = trial % 3 == 2
        if deny:
            dut.sc_busy.value = 1
        edges = await edges_until(dut, "qdeny" if deny else "qacceptn", 1 if deny else 0)
        assert edges == 3, f"stop answered at edge {edges}"
        await bench.wait(rng.randint(0, 4))
        await Timer(rng.randint(1, period - 1), unit="ps")
        dut.qreqn.value = 1
        edges = await edges_until(dut, "qdeny" if deny else "qacceptn", 0 if deny else 1)
        assert edges == 3, f"release answered at edge {edges}"
        dut.sc_busy.value = 0

    # a low pulse of qreqn that no rising edge samples is not seen
    for _ in range(8):
        await RisingEdge(dut.clk)
        await Timer(period // 8, unit="ps")
        dut.qreqn.value = 0
        await Timer(rng.randint(1, period // 2), unit="ps")
        dut.qreqn.value = 1
        for _ in range(5):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ps")
            assert int(dut.qacceptn.value) == 1 and int(dut.qdeny.value) == 0, "a pulse between edges was taken"


@cocotb.test()
async def q_channel_deny(dut):
    bench = await start(dut)
    busy = ["ig_busy", "pa_busy", "ic_busy", "ad_busy", "bf_busy", "lk_busy", "sc_busy", "pf_busy", "pr_busy"]
    for name in busy:
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        await Timer(1, unit="ps")
        assert int(dut.qactive.value) == 1, f"qactive does not follow {name}"
        accept_n, deny = await stop(bench)
        assert accept_n == 1 and deny == 1, f"no deny with {name}"
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0
        await bench.wait(3)
        assert int(dut.qdeny.value) == 1, "qdeny fell before qreqn rose"
        await release(bench)

    # cells still in the buffer
    dut.lk_used_cells.value = 1
    accept_n, deny = await stop(bench)
    assert accept_n == 1 and deny == 1
    await release(bench)
    dut.lk_used_cells.value = 0

    # an open register access: the QP command waits for its response
    bench.qp.ready_delay = 40
    await bench.write_ok(QP_CMD, 1)
    accept_n, deny = await stop(bench)
    assert accept_n == 1 and deny == 1, "accepted with a QP command open"
    await release(bench)
    await wait_qp_idle(bench)

    # and then an idle block accepts
    accept_n, deny = await stop(bench)
    assert accept_n == 0 and deny == 0
    await release(bench)


async def hold_reset(bench, cycles=8):
    """Holds rst_n low for cycles and releases it just after a rising edge, which starts cycle 0.

    Returns qacceptn and qdeny of the middle of every cycle in reset."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    outputs = []
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        outputs.append((int(dut.qacceptn.value), int(dut.qdeny.value)))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return outputs


async def sample_cycles(dut, names, count):
    """Values of the middle of cycles 0 to count - 1, called in cycle 0."""
    trace = []
    for _ in range(count):
        await FallingEdge(dut.clk)
        trace.append({name: int(getattr(dut, name).value) for name in names})
    return trace


# The unit has no reset synchronizer, so its cycles run two ahead of those of the block.
UNIT_EXIT_CYCLE = 3
READIES = ("s_axil_awready", "s_axil_wready", "s_axil_arready")


@cocotb.test()
async def q_channel_reset_run(dut):
    """A reset with qreqn high: stopped in reset, then the exit, and a read offered from cycle 0."""
    bench = await start(dut)
    outputs = await hold_reset(bench)
    assert all(pair == (0, 0) for pair in outputs), f"qacceptn and qdeny in reset: {outputs}"

    read = cocotb.start_soon(bench.read(0x000))
    names = ("qacceptn", "qdeny", "cs_qstopped", "s_axil_arvalid") + READIES
    trace = await sample_cycles(dut, names, UNIT_EXIT_CYCLE + 4)
    for cycle, sample in enumerate(trace):
        stopped = cycle < UNIT_EXIT_CYCLE
        assert sample["qacceptn"] == int(not stopped) and sample["cs_qstopped"] == int(stopped), \
            f"cycle {cycle}: {sample}"
        assert not sample["qdeny"], f"qdeny in cycle {cycle}"
        if stopped:
            assert not any(sample[name] for name in READIES), f"ready in cycle {cycle}: {sample}"
    taken = [cycle for cycle, sample in enumerate(trace) if sample["s_axil_arvalid"] and sample["s_axil_arready"]]
    assert taken and taken[0] == UNIT_EXIT_CYCLE, f"read address taken in cycles {taken}"
    value, resp = await read
    assert resp == RESP_OKAY and value == 0x4B500000 | bench.num_ports


@cocotb.test()
async def q_channel_reset_stopped(dut):
    """A reset of a stopped block released with qreqn low leaves it stopped until qreqn rises."""
    bench = await start(dut)
    accept_n, deny = await stop(bench)
    assert accept_n == 0 and deny == 0

    outputs = await hold_reset(bench)
    assert all(pair == (0, 0) for pair in outputs), f"qacceptn and qdeny in reset: {outputs}"

    # the drop counters clear after reset, so a request taken now would be denied
    names = ("qacceptn", "qdeny", "cs_qstopped", "cs_rx_hold") + READIES
    trace = await sample_cycles(dut, names, 200)
    for cycle, sample in enumerate(trace):
        expected = {"qacceptn": 0, "qdeny": 0, "cs_qstopped": 1, "cs_rx_hold": 1, **{name: 0 for name in READIES}}
        assert sample == expected, f"cycle {cycle} after the release: {sample}"

    await FallingEdge(dut.clk)
    dut.qreqn.value = 1
    edges = await edges_until(dut, "qacceptn", 1)
    assert edges == 3, f"qacceptn rose at edge {edges} after qreqn"
    assert int(dut.qdeny.value) == 0
    assert await bench.read_ok(0x008) & 0x2 == 0, "STATUS.Q_STOPPED after the exit"


@cocotb.test()
async def receive_clock_enables(dut):
    bench = await start(dut)
    ports = bench.num_ports
    for name in ("mac_rx_tvalid", "ig_busy", "pa_busy", "ic_busy"):
        for port in range(ports):
            await FallingEdge(dut.clk)
            getattr(dut, name).value = 1 << port
            await Timer(1, unit="ps")
            assert int(dut.cs_rx_clk_en.value) == 1 << port, f"{name} port {port}"
            getattr(dut, name).value = 0
    await Timer(1, unit="ps")
    assert int(dut.cs_rx_clk_en.value) == 0
    for name in ("ad_busy", "bf_busy", "lk_busy", "sc_busy", "pf_busy", "pr_busy"):
        getattr(dut, name).value = 1
        await Timer(1, unit="ps")
        assert int(dut.cs_rx_clk_en.value) == 0, f"{name} opened a receive clock"
        getattr(dut, name).value = 0
    dut.qc_init_done.value = 0
    await bench.wait(2)
    assert int(dut.cs_rx_hold.value) == 1
    assert await bench.read_ok(0x008) & 1 == 0
    dut.qc_init_done.value = 1
    await bench.wait(2)
    assert int(dut.cs_rx_hold.value) == 0
    assert await bench.read_ok(0x008) == status_expected(dut)


@cocotb.test()
async def c_header_matches_map(dut):
    """The software header against the include files and the register map of this testbench."""
    import re
    import subprocess
    import tempfile
    from pathlib import Path

    root = Path(__file__).resolve().parents[3]
    header = root / "include" / "kp_regs.h"
    names = re.findall(r"^#define (KP_\w+) ", header.read_text(), re.M)
    program = ['#include <stdio.h>', '#include "kp_regs.h"', "int main(void) {"]
    program += [f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names]
    program += [
        f'  printf("PORT{p}_QUEUE{i} %llu\\n", (unsigned long long)KP_REG_QUEUE({p}, {i}));'
        for p in range(4) for i in range(8)
    ]
    program += ['  printf("DSCP3 %llu\\n", (unsigned long long)KP_RST_DSCP_MAP(3));',
                '  printf("DSTAT %llu\\n", (unsigned long long)KP_REG_DSTAT_HI(KP_QID(3, 5), KP_DR_DROPMODE));',
                "  return 0;", "}"]
    with tempfile.TemporaryDirectory() as work:
        source = Path(work) / "check.c"
        source.write_text("\n".join(program) + "\n")
        binary = Path(work) / "check"
        subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", str(root / "include"), str(source), "-o",
                        str(binary)], check=True)
        output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = {name: int(value) for name, value in (line.split() for line in output.splitlines())}

    # names shared with the include files carry the same value
    vh = {}
    for name in ("kp_regs.vh", "kp_stats.vh", "kp_records.vh"):
        for line in (root / "rtl" / "include" / name).read_text().splitlines():
            match = re.search(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*(?:\d+'([hdb]))?([0-9A-Fa-f_]+)\s*;", line)
            if match:
                base = {"h": 16, "b": 2, "d": 10, None: 10}[match.group(2)]
                vh[match.group(1)] = int(match.group(3).replace("_", ""), base)
    shared = 0
    for name, value in values.items():
        if name in vh and not name.startswith("KP_INT_"):
            assert value == vh[name], f"{name} is {value:#x} in the header and {vh[name]:#x} in the include files"
            shared += 1
    assert shared > 60
    for name in ("KP_INT_LOSSLESS_DROP", "KP_INT_CR_UNDERFLOW", "KP_INT_ECC_UNCORRECTABLE", "KP_INT_NO_FREE_CELL",
                 "KP_INT_STORM", "KP_INT_PARITY_FATAL", "KP_INT_PFC_RX_STUCK"):
        assert values[name] == 1 << vh[name], name

    # addresses and reset values from the register map
    for port in range(4):
        for prio in range(8):
            assert values[f"PORT{port}_QUEUE{prio}"] == 0x1000 + 0x400 * port + 0x100 + 0x20 * prio
    regs = {reg.name: reg for reg in register_map(4)}
    assert values["DSCP3"] == regs["P0_DSCP_MAP3"].reset
    assert values["DSTAT"] == drop_counter_addr(29, 3) + 4
    for name, reg_name in (("KP_RST_TICK_DIV", "TICK_DIV"), ("KP_RST_PCP_MAP", "P0_PCP_MAP"),
                           ("KP_RST_REFRESH", "P0_REFRESH"), ("KP_RST_PP_XOFF", "Q0_XOFF"),
                           ("KP_RST_CTRL", "CTRL"), ("KP_P_REFRESH_MASK", "P0_REFRESH"),
                           ("KP_P_MAX_FRAME_MASK", "P0_MAX_FRAME"), ("KP_P_PFC_RX_RATE_MASK", "P0_PFC_RX_RATE"),
                           ("KP_P_PFC_RX_LIMIT_MASK", "P0_PFC_RX_LIMIT"), ("KP_RST_PFC_RX_RATE_KP4", "P0_PFC_RX_RATE")):
        want = regs[reg_name].mask if name.endswith("_MASK") else regs[reg_name].reset
        if reg_name == "CTRL":
            want = 0x100
        assert values[name] == want, f"{name} {values[name]:#x}, expected {want:#x}"
