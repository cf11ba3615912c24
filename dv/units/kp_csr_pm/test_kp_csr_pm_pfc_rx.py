"""Pause reception registers, counters, the stuck status and interrupt cause, the busy term and the port address."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from csr_bench import RESP_OKAY, RESP_SLVERR, CsrBench
from csr_map import PRIOS, port_base, port_counter_addr, pfc_rx_rate_reset

INT_STATUS = 0x00C
MAC_LO = 0x008
MAC_HI = 0x00C
INT_ENABLE = 0x010
INT_PFC_RX_STUCK = 1 << 6
PFC_RX_EN = 0x040
PFC_RX_RATE = 0x044
PFC_RX_LIMIT = 0x048
PFC_RX_PAUSE = 0x04C
PFC_RX_STUCK = 0x050
RATE_W = 17
LIMIT_W = 16
PFC_RX_FRAMES = 18
CTRL_DISCARD = 19
PFC_RX_XOFF = 20
READ_BOUND = 16
# each case takes under 20 us of simulated time, so a hang ends as a failure long before the run's time-out
WATCHDOG_US = 200


async def start(dut):
    bench = CsrBench(dut)
    await bench.start()
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pfc_rx_settings(dut):
    """Each port's enable, rate and limit drive their outputs at once, a rate of 0 is stored as 1 whatever the
    byte lanes, and the settings of one port leave the others alone."""
    bench = await start(dut)
    ports = bench.num_ports
    for port in range(ports):
        assert bench.output("cs_pfc_rx_rate", RATE_W * port, RATE_W) == pfc_rx_rate_reset(ports)
        assert bench.output("cs_pfc_rx_en", PRIOS * port, PRIOS) == 0
        assert bench.output("cs_pfc_rx_limit", LIMIT_W * port, LIMIT_W) == 0

    rng = random.Random(5)
    values = {}
    for port in range(ports):
        base = port_base(port)
        values[port] = (rng.getrandbits(8), rng.randrange(1, 1 << RATE_W), rng.getrandbits(16))
        await bench.write_ok(base + PFC_RX_EN, values[port][0] | 0xFFFFFF00)
        await bench.write_ok(base + PFC_RX_RATE, values[port][1] | 0xFFFE0000)
        await bench.write_ok(base + PFC_RX_LIMIT, values[port][2] | 0xFFFF0000)
    await bench.wait(1)
    for port in range(ports):
        base = port_base(port)
        enable, rate, limit = values[port]
        assert bench.output("cs_pfc_rx_en", PRIOS * port, PRIOS) == enable
        assert bench.output("cs_pfc_rx_rate", RATE_W * port, RATE_W) == rate
        assert bench.output("cs_pfc_rx_limit", LIMIT_W * port, LIMIT_W) == limit
        assert await bench.read_ok(base + PFC_RX_EN) == enable
        assert await bench.read_ok(base + PFC_RX_RATE) == rate
        assert await bench.read_ok(base + PFC_RX_LIMIT) == limit

    # zero as a whole word, and zero left by a write of some lanes into a value held in those lanes only
    base = port_base(ports - 1)
    cases = [
        (0x00003, 0, 4, 0x00000000, 1),
        (0x00100, 1, 1, 0x00, 1),
        (0x10000, 2, 1, 0x00, 1),
        (0x00001, 0, 2, 0x0000, 1),
        (0x10000, 0, 2, 0x0000, 0x10000),
        (0x00005, 2, 1, 0x01, 0x10005),
        (0x1FFFF, 0, 4, 0xFFFE0000, 1),
    ]
    for held, offset, length, data, want in cases:
        await bench.write_ok(base + PFC_RX_RATE, held)
        assert await bench.read_ok(base + PFC_RX_RATE) == held
        await bench.write_ok(base + PFC_RX_RATE + offset, data, length=length)
        got = await bench.read_ok(base + PFC_RX_RATE)
        assert got == want, f"rate {held:#x} after {data:#x} at byte {offset}: {got:#x}, expected {want:#x}"
        assert bench.output("cs_pfc_rx_rate", RATE_W * (ports - 1), RATE_W) == want
    for port in range(ports - 1):
        assert bench.output("cs_pfc_rx_rate", RATE_W * port, RATE_W) == values[port][1]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pfc_rx_pause_readback(dut):
    """PFC_RX_PAUSE shows the port's bits of the pause input and ignores writes with OKAY."""
    bench = await start(dut)
    rng = random.Random(9)
    for _ in range(6):
        pause = rng.getrandbits(PRIOS * bench.num_ports)
        dut.pr_pause.value = pause
        for port in range(bench.num_ports):
            want = (pause >> (PRIOS * port)) & 0xFF
            assert await bench.read_ok(port_base(port) + PFC_RX_PAUSE) == want
            assert await bench.write(port_base(port) + PFC_RX_PAUSE, 0xFF ^ want) == RESP_OKAY
            assert await bench.read_ok(port_base(port) + PFC_RX_PAUSE) == want
    dut.pr_pause.value = 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_block_holes(dut):
    """Every word of a port block from 0x060 to 0x0FC answers SLVERR with zero data."""
    bench = await start(dut)
    for port in range(bench.num_ports):
        for offset in range(0x060, 0x100, 4):
            addr = port_base(port) + offset
            value, resp = await bench.read(addr)
            assert resp == RESP_SLVERR and value == 0, f"read {addr:#06x}: response {resp}, data {value:#x}"
            assert await bench.write(addr, 0xFFFFFFFF) == RESP_SLVERR, f"write {addr:#06x}"
        assert await bench.read_ok(port_base(port) + PFC_RX_EN) == 0
        assert await bench.read_ok(port_base(port) + PFC_RX_STUCK) == 0


async def stuck_pulse(bench, value):
    await bench.pulse("pr_stuck", value)
    await bench.wait(1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stuck_status_and_interrupt(dut):
    """A stuck pulse sets its status bit and cause 6, a write of one clears the bit, a zero leaves it."""
    bench = await start(dut)
    for port in range(bench.num_ports):
        base = port_base(port)
        for prio in (0, 5, 7):
            bit = 1 << (port * PRIOS + prio)
            await stuck_pulse(bench, bit)
            assert await bench.read_ok(base + PFC_RX_STUCK) == 1 << prio
            for other in range(bench.num_ports):
                if other != port:
                    assert await bench.read_ok(port_base(other) + PFC_RX_STUCK) == 0
            assert await bench.read_ok(INT_STATUS) == INT_PFC_RX_STUCK
            await bench.write_ok(base + PFC_RX_STUCK, 0xFF ^ (1 << prio))
            assert await bench.read_ok(base + PFC_RX_STUCK) == 1 << prio, "a zero bit cleared the status"
            await bench.write_ok(base + PFC_RX_STUCK, 1 << prio)
            assert await bench.read_ok(base + PFC_RX_STUCK) == 0
            await bench.write_ok(INT_STATUS, INT_PFC_RX_STUCK)
            assert await bench.read_ok(INT_STATUS) == 0

    # several bits of several ports in one cycle raise one cause
    everything = (1 << bench.nq) - 1
    await bench.write_ok(INT_ENABLE, INT_PFC_RX_STUCK)
    await stuck_pulse(bench, everything)
    await bench.wait(2)
    assert bench.irq_trace[-1] == 1
    for port in range(bench.num_ports):
        assert await bench.read_ok(port_base(port) + PFC_RX_STUCK) == 0xFF
        await bench.write_ok(port_base(port) + PFC_RX_STUCK, 0xFF)
    await bench.write_ok(INT_STATUS, INT_PFC_RX_STUCK)
    await bench.wait(3)
    assert bench.irq_trace[-1] == 0
    assert await bench.read_ok(INT_STATUS) == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stuck_set_wins_over_clear(dut):
    """A stuck pulse placed at each cycle around the clearing write: one before the write's cycle is
    cleared, one in the same cycle or later stays set."""
    bench = await start(dut)
    port = bench.num_ports - 1
    prio = 3
    bit = 1 << (port * PRIOS + prio)
    base = port_base(port)
    clear_write = dut.u_regs.g_port[port].stuck_clear_write
    placements = set()
    for offset in range(10):
        # the bit is set before the write in every trial
        await stuck_pulse(bench, bit)
        cycles = {}

        async def watch_clear():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                # the strobe seen after an edge is taken at the next one, where the pulse driven before it is
                if int(clear_write.value):
                    cycles["clear"] = bench.cycle + 1
                    return

        async def pulse_at():
            await bench.wait(offset)
            await FallingEdge(dut.clk)
            dut.pr_stuck.value = bit
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycles["set"] = bench.cycle
            await FallingEdge(dut.clk)
            dut.pr_stuck.value = 0

        watcher = cocotb.start_soon(watch_clear())
        pulser = cocotb.start_soon(pulse_at())
        await bench.write_ok(base + PFC_RX_STUCK, 1 << prio)
        await pulser
        await watcher
        await bench.wait(2)
        got = await bench.read_ok(base + PFC_RX_STUCK)
        want = 1 << prio if cycles["set"] >= cycles["clear"] else 0
        placements.add((cycles["set"] > cycles["clear"]) - (cycles["set"] < cycles["clear"]))
        assert got == want, f"pulse at cycle {cycles['set']}, clear at {cycles['clear']}: status {got:#x}"
        await bench.write_ok(base + PFC_RX_STUCK, 0xFF)
    assert placements == {-1, 0, 1}, f"pulse placements before, at and after the clear: {sorted(placements)}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pause_counters_every_cycle(dut):
    """Every pause reception event on every port in every cycle, then random patterns, with counter reads
    running into the stream: each read returns within 16 cycles a value between the counts before and after
    it, and the final counts are exact."""
    bench = await start(dut)
    ports = bench.num_ports
    rng = random.Random(11)
    indices = [PFC_RX_FRAMES, CTRL_DISCARD] + [PFC_RX_XOFF + prio for prio in range(PRIOS)]
    counts = {(port, index): 0 for port in range(ports) for index in indices}
    history = {key: [] for key in counts}
    full = 2000
    cycles = 4000

    def drive(valid, ctrl, xoff):
        dut.ig_pause_valid.value = valid
        dut.ig_ctrl_ev.value = ctrl
        dut.pr_ev_xoff.value = xoff
        for port in range(ports):
            events = [(valid >> port) & 1, (ctrl >> port) & 1] + [(xoff >> (port * PRIOS + prio)) & 1
                                                                   for prio in range(PRIOS)]
            for index, event in zip(indices, events):
                if event:
                    counts[(port, index)] += 1
                    history[(port, index)].append(bench.cycle + 1)

    async def hammer():
        for step in range(cycles):
            await FallingEdge(dut.clk)
            if step < full:
                drive((1 << ports) - 1, (1 << ports) - 1, (1 << (ports * PRIOS)) - 1)
            else:
                drive(rng.getrandbits(ports), rng.getrandbits(ports), rng.getrandbits(ports * PRIOS))
        await FallingEdge(dut.clk)
        drive(0, 0, 0)

    accepts, returns, watcher = bench.watch_reads()
    driver = cocotb.start_soon(hammer())
    await bench.wait(3)
    checked = 0
    while not driver.done():
        key = (rng.randrange(ports), rng.choice(indices))
        first = len(accepts)
        value = await bench.read_ok(port_counter_addr(*key))
        accept = accepts[first]
        returned = returns[first]
        assert returned - accept <= READ_BOUND, f"read of counter {key} took {returned - accept} cycles"
        low = sum(1 for cycle in history[key] if cycle < accept)
        high = sum(1 for cycle in history[key] if cycle <= returned)
        assert low <= value <= high, f"counter {key} read {value} outside {low}..{high}"
        checked += 1
    await driver
    watcher.cancel()
    await bench.wait(5)
    assert checked > 100, f"only {checked} reads ran into the stream"
    for (port, index), want in counts.items():
        got = await bench.read64(port_counter_addr(port, index))
        assert got == want, f"port {port} counter {index}: {got}, expected {want}"
    for port in range(ports):
        for index in range(PFC_RX_FRAMES):
            assert await bench.read64(port_counter_addr(port, index)) == 0, f"port {port} counter {index} moved"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pause_timer_busy(dut):
    """A running pause timer of any port raises qactive without a clock and denies a stop; with none running
    the block accepts."""
    bench = await start(dut)
    for port in range(bench.num_ports):
        await FallingEdge(dut.clk)
        dut.pr_busy.value = 1 << port
        await Timer(1, unit="ps")
        assert int(dut.qactive.value) == 1, f"qactive does not follow the pause timers of port {port}"
        dut.qreqn.value = 0
        await bench.wait(5)
        assert int(dut.qdeny.value) == 1 and int(dut.qacceptn.value) == 1, f"no deny with port {port} busy"
        dut.pr_busy.value = 0
        await bench.wait(3)
        assert int(dut.qdeny.value) == 1, "qdeny fell before qreqn rose"
        dut.qreqn.value = 1
        await bench.wait(4)
        assert int(dut.qdeny.value) == 0 and int(dut.qacceptn.value) == 1

    # with the clock stopped, qactive follows the busy term alone
    dut.qreqn.value = 0
    await bench.wait(5)
    assert int(dut.qacceptn.value) == 0 and int(dut.qdeny.value) == 0
    await FallingEdge(dut.clk)
    bench.clock.stop()
    await Timer(30, unit="ns")
    assert int(dut.qactive.value) == 0
    dut.pr_busy.value = 1
    await Timer(1, unit="ns")
    assert int(dut.qactive.value) == 1
    dut.pr_busy.value = 0
    await Timer(1, unit="ns")
    assert int(dut.qactive.value) == 0
    bench.clock.start(start_high=False)
    dut.qreqn.value = 1
    await bench.wait(4)
    assert int(dut.qacceptn.value) == 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mac_address_in_force(dut):
    """A port's address and the flag that it is not zero change together, in the cycle in which the write's
    s_axil_bvalid rises, under whole-word and single-lane writes to either register."""
    bench = await start(dut)
    port = bench.num_ports - 1
    base = port_base(port)
    bench.watch = ["cs_mac_addr", "cs_mac_set", "s_axil_bvalid"]
    bench.samples = {}
    # offset, data, bytes, and the address after the write
    writes = [
        (MAC_LO, 0x00000000, 4, 0x0000_0000_0000),
        (MAC_HI, 0x0100, 2, 0x0100_0000_0000),
        (MAC_LO + 3, 0x5A, 1, 0x0100_5A00_0000),
        (MAC_HI, 0x00000000, 4, 0x0000_5A00_0000),
        (MAC_LO + 3, 0x00, 1, 0x0000_0000_0000),
        (MAC_HI + 1, 0x80, 1, 0x8000_0000_0000),
        (MAC_HI, 0xFFFF0000, 4, 0x0000_0000_0000),
        (MAC_LO, 0xFFFFFFFF, 4, 0x0000_FFFF_FFFF),
        (MAC_LO + 1, 0x0000, 2, 0x0000_FF00_00FF),
        (MAC_LO, 0x00000000, 4, 0x0000_0000_0000),
    ]
    address = 0
    for offset, data, length, after in writes:
        mark = len(bench.samples.get("s_axil_bvalid", []))
        await bench.write_ok(base + offset, data, length=length)
        await bench.wait(2)
        bvalid = bench.samples["s_axil_bvalid"]
        rise = next(i for i in range(max(mark, 1), len(bvalid)) if bvalid[i] and not bvalid[i - 1])
        for index, want in ((rise - 1, address), (rise, after)):
            got = (bench.samples["cs_mac_addr"][index] >> (48 * port)) & ((1 << 48) - 1)
            flag = (bench.samples["cs_mac_set"][index] >> port) & 1
            assert got == want, f"write {data:#x} at {offset:#x}: address {got:012x}, expected {want:012x}"
            assert flag == int(want != 0), f"write {data:#x} at {offset:#x}: flag {flag} with address {want:012x}"
        changes = [i for i in range(mark + 1, len(bvalid))
                   if bench.samples["cs_mac_set"][i] != bench.samples["cs_mac_set"][i - 1]]
        assert changes in ([], [rise]), f"write {data:#x} at {offset:#x}: flag moved at {changes}, bvalid at {rise}"
        address = after
    assert bench.output("cs_mac_set", 0, bench.num_ports) == 0
    assert bench.output("cs_mac_addr", 0, 48 * bench.num_ports) == 0
