import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from csr_bench import RESP_OKAY, RESP_SLVERR, CsrBench
from csr_map import CNT_W, port_base, port_counter_addr

COMMIT = 0x018
SHARED_USED = 0x07C
CARVE = 0x058
CARVE_USED = 0x05C
CARVE_MASK = 0x3FFF
CARVE_ADMIT = 28
CARVE_MISS = 29
READ_BOUND = 16


async def start(dut):
    bench = CsrBench(dut)
    await bench.start()
    return bench


def active_carve(bench, port):
    return bench.output("cs_carve", CNT_W * port, CNT_W)


@cocotb.test()
async def carve_reset_shadow_and_commit(dut):
    bench = await start(dut)
    ports = bench.num_ports
    assert bench.output("cs_carve", 0, CNT_W * ports) == 0, "cs_carve not zero after reset"
    for port in range(ports):
        assert await bench.read_ok(port_base(port) + CARVE) == 0
        assert await bench.read_ok(port_base(port) + CARVE_USED) == 0
    assert await bench.read_ok(SHARED_USED) == 0

    # a write lands in the shadow only
    first = [100 + 37 * port for port in range(ports)]
    for port, value in enumerate(first):
        await bench.write_ok(port_base(port) + CARVE, value)
    await bench.wait(3)
    for port, value in enumerate(first):
        assert await bench.read_ok(port_base(port) + CARVE) == value
        assert active_carve(bench, port) == 0, f"port {port} CARVE acted before COMMIT"
    await bench.write_ok(COMMIT, 1)
    await bench.wait(2)
    for port, value in enumerate(first):
        assert active_carve(bench, port) == value, f"port {port} active CARVE {active_carve(bench, port)}"

    # the field is 14 bits, the output a zero-extended cell count
    await bench.write_ok(port_base(ports - 1) + CARVE, 0xFFFFFFFF)
    assert await bench.read_ok(port_base(ports - 1) + CARVE) == CARVE_MASK
    assert active_carve(bench, ports - 1) == first[-1]

    # the shadow reads back while the old active value still acts
    second = [value ^ 0x1555 for value in first]
    for port, value in enumerate(second):
        await bench.write_ok(port_base(port) + CARVE, value)
    for port in range(ports):
        assert await bench.read_ok(port_base(port) + CARVE) == second[port]
        assert active_carve(bench, port) == first[port]
    await bench.write_ok(COMMIT, 1)
    await bench.wait(2)
    for port in range(ports):
        assert active_carve(bench, port) == second[port]

    # clearing the carve is a commit like any other
    for port in range(ports):
        await bench.write_ok(port_base(port) + CARVE, 0)
    await bench.write_ok(COMMIT, 1)
    await bench.wait(2)
    assert bench.output("cs_carve", 0, CNT_W * ports) == 0


@cocotb.test()
async def carve_moves_with_headroom(dut):
    """CARVE and HEADROOM written together reach the active set in the same cycle."""
    bench = await start(dut)
    ports = bench.num_ports
    bench.watch = ["cs_carve", "cs_headroom"]
    for port in range(ports):
        await bench.write_ok(port_base(port) + CARVE, 1 + port)
        await bench.write_ok(port_base(port) + 0x01C, 2 + port)
    await bench.write_ok(COMMIT, 1)
    await bench.wait(4)
    steps = {}
    for name in bench.watch:
        trace = bench.samples[name]
        steps[name] = [i for i in range(1, len(trace)) if trace[i] != trace[i - 1]]
    assert len(steps["cs_carve"]) == 1 and steps["cs_carve"] == steps["cs_headroom"], f"changes {steps}"


async def read_moving(bench, name, addr, width, reads, seed):
    """Reads addr while the input name takes a new value every cycle, and checks each read against the
    values the input held from the cycle after the address was accepted to the rise of rvalid."""
    dut = bench.dut
    rng = random.Random(seed)
    trace = []
    accepts = []
    returns = []

    async def drive():
        while True:
            await FallingEdge(dut.clk)
            getattr(dut, name).value = rng.getrandbits(width)

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            trace.append(int(getattr(dut, name).value))
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                accepts.append(len(trace) - 1)
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                returns.append(len(trace) - 1)

    driver = cocotb.start_soon(drive())
    watcher = cocotb.start_soon(watch())
    results = []
    for _ in range(reads):
        results.append(await bench.read_ok(addr))
    driver.kill()
    watcher.kill()
    return trace, accepts, returns, results


@cocotb.test()
async def used_counts_read_in_window(dut):
    bench = await start(dut)
    ports = bench.num_ports
    checks = [("ad_shared_total", SHARED_USED, CNT_W, 0, 0x7FFF)]
    checks += [("ad_carve_port_used", port_base(port) + CARVE_USED, CNT_W * ports, CNT_W * port, CARVE_MASK)
               for port in range(ports)]
    for seed, (name, addr, width, lsb, mask) in enumerate(checks):
        trace, accepts, returns, results = await read_moving(bench, name, addr, width, 20, seed)
        assert len(accepts) == len(returns) == len(results)
        for accept, ret, value in zip(accepts, returns, results):
            assert ret - accept <= READ_BOUND, f"read of {addr:#06x} took {ret - accept} cycles"
            window = {(held >> lsb) & mask for held in trace[accept + 1 : ret + 1]}
            assert value in window, f"read of {addr:#06x} returned {value:#x}, window {sorted(window)}"

    # a steady value reads back whole, each port its own
    values = [0x2AAA - 0x111 * port for port in range(ports)]
    dut.ad_carve_port_used.value = sum(value << (CNT_W * port) for port, value in enumerate(values))
    dut.ad_shared_total.value = 0x7ABC
    await bench.wait(2)
    for port, value in enumerate(values):
        assert await bench.read_ok(port_base(port) + CARVE_USED) == value
    assert await bench.read_ok(SHARED_USED) == 0x7ABC

    # read only: a write answers OKAY and changes nothing
    for port in range(ports):
        assert await bench.write(port_base(port) + CARVE_USED, 0) == RESP_OKAY
        assert await bench.read_ok(port_base(port) + CARVE_USED) == values[port]
        assert await bench.read_ok(port_base(port) + CARVE) == 0
    assert await bench.write(SHARED_USED, 0) == RESP_OKAY
    assert await bench.read_ok(SHARED_USED) == 0x7ABC


@cocotb.test()
async def carve_counters_every_cycle(dut):
    bench = await start(dut)
    ports = bench.num_ports
    rng = random.Random(5)
    expected = [[0, 0] for _ in range(ports)]
    patterns = [(1 << (2 * ports)) - 1] * 300
    patterns += [int("01" * ports, 2)] * 40 + [int("10" * ports, 2)] * 40
    patterns += [rng.getrandbits(2 * ports) for _ in range(200)]
    await FallingEdge(dut.clk)
    for value in patterns:
        dut.ad_carve_ev.value = value
        for port in range(ports):
            expected[port][0] += (value >> (2 * port)) & 1
            expected[port][1] += (value >> (2 * port + 1)) & 1
        await FallingEdge(dut.clk)
    dut.ad_carve_ev.value = 0
    await bench.wait(2)
    for port in range(ports):
        admit = await bench.read64(port_counter_addr(port, CARVE_ADMIT))
        miss = await bench.read64(port_counter_addr(port, CARVE_MISS))
        assert (admit, miss) == tuple(expected[port]), \
            f"port {port}: admit {admit}, miss {miss}, expected {expected[port]}"
        for neighbour in (9, 27):
            assert await bench.read64(port_counter_addr(port, neighbour)) == 0, f"port {port} counter {neighbour}"

    # reads while both events come every cycle stay within the bound and between the counts
    accepts, returns, watcher = bench.watch_reads()
    start_cycle = bench.cycle
    await FallingEdge(dut.clk)
    dut.ad_carve_ev.value = (1 << (2 * ports)) - 1
    for port in range(ports):
        for index in (CARVE_ADMIT, CARVE_MISS):
            first = len(accepts)
            low = await bench.read_ok(port_counter_addr(port, index))
            assert returns[first] - accepts[first] <= READ_BOUND
            base = expected[port][index - CARVE_ADMIT]
            assert base + accepts[first] - start_cycle - 2 <= low <= base + returns[first] - start_cycle, \
                f"port {port} counter {index} read {low} during events"
    await FallingEdge(dut.clk)
    dut.ad_carve_ev.value = 0
    watcher.kill()


@cocotb.test()
async def slverr_beside_the_carve(dut):
    bench = await start(dut)
    ports = bench.num_ports
    holes = [0x080]
    for port in range(ports):
        holes += [port_base(port) + 0x060, port_counter_addr(port, 30), port_counter_addr(port, 30) + 4,
                  port_counter_addr(port, 31), port_counter_addr(port, 31) + 4]
    for port in range(ports, 4):
        holes += [port_base(port) + CARVE, port_base(port) + CARVE_USED, port_counter_addr(port, CARVE_ADMIT),
                  port_counter_addr(port, CARVE_MISS) + 4]
    for addr in holes:
        value, resp = await bench.read(addr)
        assert resp == RESP_SLVERR and value == 0, f"read {addr:#06x}: response {resp}, data {value:#x}"
        assert await bench.write(addr, 0xFFFFFFFF) == RESP_SLVERR, f"write {addr:#06x}"
    for port in range(ports):
        assert await bench.read_ok(port_base(port) + CARVE) == 0
        for index in (CARVE_ADMIT, CARVE_MISS):
            value, resp = await bench.read(port_counter_addr(port, index) + 4)
            assert resp == RESP_OKAY and value == 0
    assert bench.output("cs_carve", 0, CNT_W * ports) == 0
