"""Unit tests of the cell buffer against the free-list stand-in and the bank model."""

import cocotb

from buf_bench import BANKS, CODE_W, FIFO_DEPTH, LANE_W, LANES, ROW_W, ROWS, BufBench, Config

WATCHDOG_US = 2000
ALL_BANKS = (1 << BANKS) - 1


def bank_of(index):
    return index >> ROW_W


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def steering_and_packing(dut):
    """Writes pack into bank 0 and move to the lowest other bank while bank 0 is read."""
    bench = BufBench(dut, Config(), seed=11)
    await bench.start()

    # no reads: every cell lands in bank 0
    for _ in range(200):
        bench.send(bench.random_cell())
    await bench.drain()
    assert len(bench.writes) == 200
    assert all(bank_of(index) == 0 for _, index, _ in bench.writes), "writes left bank 0 with no read"

    # reads of bank 0 while cells arrive push writes to bank 1
    bench.writes.clear()
    bench.read_oldest(150)
    for _ in range(150):
        bench.send(bench.random_cell())
    await bench.drain()
    banks = [bank_of(index) for _, index, _ in bench.writes]
    assert banks.count(1) > 0, "no write was steered away from the read bank"
    assert set(banks) <= {0, 1}, f"writes spread beyond bank 1: {sorted(set(banks))}"

    # with bank 0 and 1 unavailable, the lowest remaining bank takes the writes
    bench.writes.clear()
    bench.avail_mask = ALL_BANKS & ~0b11
    for _ in range(40):
        bench.send(bench.random_cell())
    await bench.drain()
    assert all(bank_of(index) == 2 for _, index, _ in bench.writes)

    # free-list heads that drop for a cycle after each pop spread writes over two banks
    bench.avail_mask = ALL_BANKS
    bench.cfg.avail_gap = True
    bench.writes.clear()
    for _ in range(60):
        bench.send(bench.random_cell())
    bench.read_oldest(60)
    await bench.drain()
    assert {bank_of(index) for _, index, _ in bench.writes} <= {0, 1, 2}

    bench.read_oldest()
    await bench.drain()
    bench.check_done()
    assert len(bench.delivered) == len(bench.fires)
    dut._log.info("writes checked against the lowest-bank rule, %d reads returned", len(bench.delivered))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def forced_write_delays_read(dut):
    """With only the read bank free, the write takes it and the read fires one cycle late."""
    bench = BufBench(dut, Config(), seed=12)
    await bench.start()
    for bank in range(1, BANKS):
        bench.link.take_all(bank)

    for _ in range(12):
        bench.send(bench.random_cell())
    await bench.drain()
    assert all(bank_of(index) == 0 for _, index, _ in bench.writes)

    # reads and writes of bank 0 together
    bench.fires.clear()
    for _ in range(12):
        bench.send(bench.random_cell())
    await bench.step(1)
    bench.read_oldest(12)
    await bench.drain()

    delays = [delay for _, _, delay in bench.fires]
    assert bench.conflicts > 0, "no write met a read of its bank"
    assert delays.count(2) == bench.conflicts, "a read was delayed without a forced write"
    assert all(delay in (1, 2) for delay in delays)
    dut._log.info("%d reads delayed by a forced write, %d on time", delays.count(2), delays.count(1))

    bench.read_oldest()
    await bench.drain()
    bench.check_done()
    assert len(bench.delivered) == 24


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def single_bank_full_rate(dut):
    """With free cells in the read bank alone, writes win once the FIFO is half full."""
    bench = BufBench(dut, Config(), seed=19)
    await bench.start()
    for bank in range(1, BANKS):
        bench.link.take_all(bank)
    for _ in range(300):
        bench.send(bench.random_cell())
    await bench.drain()

    # every read and every write meets bank 0, with a cell arriving every cycle
    bench.fires.clear()
    for _ in range(200):
        bench.send(bench.random_cell())
    bench.read_oldest(300)
    await bench.drain(limit=5000)
    bench.read_oldest()
    await bench.drain()
    bench.check_done()

    delays = [delay for _, _, delay in bench.fires]
    dut._log.info(
        "fifo peak %d, %d forced writes, longest read wait %d cycles",
        bench.fifo_peak,
        bench.conflicts,
        max(delays) - 1,
    )
    assert not bench.drops
    assert bench.fifo_peak < FIFO_DEPTH, f"fifo reached {bench.fifo_peak}"
    assert max(delays) > 2, "no read waited behind a run of writes"
    assert len(bench.delivered) == 500


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def secded_injected_errors(dut):
    """Single-bit errors are corrected and counted once per cell, double-bit errors flagged."""
    bench = BufBench(dut, Config(), seed=13)
    await bench.start()
    for _ in range(48):
        bench.send(bench.random_cell())
    await bench.drain()
    cells = list(bench.written)
    rng = bench.rng

    expect_corr = 0
    expect_uncorr = 0
    flagged = set()

    # one flipped bit, data or check, in one lane
    for index in cells[0:12]:
        lane = rng.randrange(LANES)
        bench.flip(index, [lane * CODE_W + rng.randrange(CODE_W)])
        expect_corr += 1

    # one flipped bit in every lane of the cell counts once
    for index in cells[12:18]:
        bench.flip(index, [lane * CODE_W + rng.randrange(CODE_W) for lane in range(LANES)])
        expect_corr += 1

    # two flipped bits in one lane
    for index in cells[18:26]:
        lane = rng.randrange(LANES)
        first, second = rng.sample(range(CODE_W), 2)
        bench.flip(index, [lane * CODE_W + first, lane * CODE_W + second])
        expect_uncorr += 1
        flagged.add(index)

    # a corrected lane and an uncorrectable lane in one cell
    for index in cells[26:28]:
        bench.flip(index, [0 * CODE_W + 5, 3 * CODE_W + 1, 3 * CODE_W + LANE_W + 2])
        expect_corr += 1
        expect_uncorr += 1
        flagged.add(index)

    original = dict(bench.stored)
    bench.read_oldest()
    for request in bench.reads:
        request.expect_uncorr = request.cell in flagged
    await bench.drain()
    bench.check_done()

    assert len(bench.delivered) == 48
    assert bench.corr_events == expect_corr, f"{bench.corr_events} corrected events, expected {expect_corr}"
    assert bench.uncorr_events == expect_uncorr, f"{bench.uncorr_events} uncorrectable, expected {expect_uncorr}"

    # the lanes without a double error still come back corrected
    lane_mask = (1 << LANE_W) - 1
    for _, index, data, _ in bench.delivered:
        if index in cells[26:28]:
            for lane in range(LANES):
                if lane != 3:
                    got = (data >> (lane * LANE_W)) & lane_mask
                    want = (original[index] >> (lane * LANE_W)) & lane_mask
                    assert got == want, f"cell {index:#x} lane {lane} not corrected"
    dut._log.info("%d corrected and %d uncorrectable cells", bench.corr_events, bench.uncorr_events)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def burst_into_sleeping_banks(dut):
    """A burst arriving with seven banks asleep loses no cell and never overflows the FIFO."""
    bench = BufBench(dut, Config(sleep_en=1, sleep_idle=2, tick_period=8), seed=14)
    await bench.start()
    await bench.wait_sleep(ALL_BANKS & ~1)

    # more cells than bank 0 holds, back to back, with reads joining halfway
    for _ in range(ROWS + 1200):
        bench.send(bench.random_cell())
    await bench.step(1500)
    bench.read_oldest(600)
    await bench.drain(limit=40000)
    assert not bench.drops, f"{len(bench.drops)} cells dropped"
    assert len(bench.writes) == ROWS + 1200
    assert bench.fifo_peak < 16, f"fifo reached {bench.fifo_peak}"
    woken = {bank_of(index) for _, index, _ in bench.writes}
    dut._log.info("banks written %s, fifo peak %d", sorted(woken), bench.fifo_peak)

    # read everything back, then the buffer goes idle and the banks sleep again
    bench.read_oldest()
    await bench.drain(limit=40000)
    bench.check_done()
    await bench.wait_sleep(ALL_BANKS & ~1, limit=2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sleep_enable_and_spare(dut):
    """Without the enable nothing sleeps; with it, traffic keeps a spare bank awake."""
    bench = BufBench(dut, Config(sleep_en=0, sleep_idle=1, tick_period=4), seed=15)
    await bench.start()
    for _ in range(300):
        bench.send(bench.random_cell())
    await bench.drain()
    await bench.step(200)
    assert all(sleep == 0 for _, sleep, _, _ in bench.sleep_trace), "a bank slept with sleep disabled"
    bench.read_oldest()
    await bench.drain()

    dut.cs_sleep_en.value = 1
    bench.cfg.sleep_en = 1
    await bench.wait_sleep(ALL_BANKS & ~1)
    start = len(bench.sleep_trace)

    # traffic: at least two awake banks with free cells from the wake time on
    for _ in range(400):
        bench.send(bench.random_cell())
    await bench.step(300)
    bench.read_oldest(200)
    await bench.drain()
    trace = bench.sleep_trace[start:]
    awake_two = [cycle for cycle, sleep, awake, _ in trace if bin(awake).count("1") >= 2]
    assert awake_two, "no spare bank was woken"
    assert awake_two[0] - trace[0][0] <= 2 + 4 + 8, "spare bank woke late"
    bench.read_oldest()
    await bench.drain()
    bench.check_done()

    # disabling sleep wakes every bank
    await bench.wait_sleep(ALL_BANKS & ~1)
    dut.cs_sleep_en.value = 0
    await bench.step(2)
    assert int(dut.bf_bank_sleep.value) == 0
    await bench.step(6)
    assert int(dut.bf_bank_awake.value) == ALL_BANKS


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def low_occupancy_sleep(dut):
    """Under a quarter of the cells in use, at least five banks sleep."""
    bench = BufBench(dut, Config(sleep_en=1, sleep_idle=4, tick_period=8), seed=16)
    await bench.start()
    await bench.wait_sleep(ALL_BANKS & ~1)
    start = len(bench.sleep_trace)

    # steady arrivals with reads trailing just under a quarter of the cells
    lag = 3950
    total = 9000
    sent = 0
    while sent < total or bench.written:
        if sent < total and len(bench.tx) < 4:
            for _ in range(4):
                bench.send(bench.random_cell())
                sent += 1
        if len(bench.written) > lag or (sent >= total and not bench.tx):
            if len(bench.reads) < 4:
                bench.read_oldest(4)
        await bench.step()
    await bench.drain(limit=40000)
    bench.check_done()

    trace = bench.sleep_trace[start:]
    quarter = BANKS * ROWS // 4
    low = [(cycle, sleep, used) for cycle, sleep, _, used in trace if used < quarter]
    short = [entry for entry in low if bin(entry[1]).count("1") < 5]
    peak = max(used for _, _, _, used in trace)
    dut._log.info(
        "%d cycles below a quarter, %d with fewer than five banks asleep, peak use %d",
        len(low),
        len(short),
        peak,
    )
    assert low, "occupancy never stayed below a quarter"
    assert not short, f"fewer than five banks asleep at {short[:5]}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def drops_reject_and_nofree(dut):
    """Rejected ports and a buffer with no free cell drop the cell with the right flag."""
    bench = BufBench(dut, Config(), seed=17)
    await bench.start()

    # rejected port
    port = bench.num_ports - 1
    bench.port_rej[port] = 1
    for _ in range(20):
        bench.send(bench.random_cell(port=port))
    await bench.drain()
    assert len(bench.drops) == 20 and all(reason == "rej" for _, _, reason in bench.drops)
    bench.port_rej[port] = 0

    # no free cell in any bank
    held = {bank: bench.link.take_all(bank) for bank in range(BANKS)}
    bench.drops.clear()
    for _ in range(10):
        bench.send(bench.random_cell())
    await bench.drain()
    assert len(bench.drops) == 10 and all(reason == "nofree" for _, _, reason in bench.drops)
    assert int(dut.bf_busy.value) == 0

    # free cells only in a sleeping bank: the cell waits for the wake
    bench.link.free[5].extend(held[5][:4])
    bench.cfg.sleep_en = 1
    dut.cs_sleep_en.value = 1
    bench.drops.clear()
    bench.writes.clear()
    await bench.step(20)
    bench.send(bench.random_cell())
    await bench.drain()
    assert not bench.drops
    assert [bank_of(index) for _, index, _ in bench.writes] == [5]
    bench.read_oldest()
    await bench.drain()
    bench.check_done()


async def random_traffic(dut, seed, cycles):
    bench = BufBench(dut, Config(sleep_en=1, sleep_idle=3, tick_period=16), seed=seed)
    await bench.start()
    rng = bench.rng
    bench.link.shuffle()
    phase = 0
    while bench.cycle < cycles:
        if bench.cycle % 500 == 0:
            phase = rng.randrange(4)
            bench.cfg.avail_gap = rng.random() < 0.3
            for port in range(bench.num_ports):
                bench.port_rej[port] = int(rng.random() < 0.15)
        arrive = (0.9, 0.5, 0.1, 0.0)[phase]
        leave = (0.6, 0.9, 0.95, 1.0)[phase]
        if rng.random() < arrive and len(bench.tx) < 2:
            bench.send(bench.random_cell())
        if bench.written and rng.random() < leave and len(bench.reads) < 3:
            if rng.random() < 0.5:
                bench.read_any()
            else:
                bench.read_oldest(rng.randint(1, 3))
        await bench.step()
    for port in range(bench.num_ports):
        bench.port_rej[port] = 0
    await bench.drain(limit=40000)
    bench.read_oldest()
    await bench.drain(limit=40000)
    bench.check_done()
    rejected = sum(1 for _, _, reason in bench.drops if reason == "rej")
    nofree = sum(1 for _, _, reason in bench.drops if reason == "nofree")
    assert nofree == 0
    dut._log.info(
        "%d writes, %d rejected, %d reads, %d forced writes, fifo peak %d",
        len(bench.writes),
        rejected,
        len(bench.delivered),
        bench.conflicts,
        bench.fifo_peak,
    )
    assert bench.fifo_peak < 16


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def random_mix(dut):
    """Random arrivals, rejects, reads and sleep against the model."""
    await random_traffic(dut, seed=21, cycles=30000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_time_before_sleep(dut):
    """Banks above 0 sleep once the buffer has been empty for the idle time, not before."""
    idle_us = 5
    period = 10
    bench = BufBench(dut, Config(sleep_en=1, sleep_idle=idle_us, tick_period=period), seed=18)
    await bench.start()
    await bench.wait_sleep(ALL_BANKS & ~1)

    for _ in range(100):
        bench.send(bench.random_cell())
    await bench.step(40)
    bench.read_oldest()
    await bench.drain()
    assert bench.link.used() > 0
    assert int(dut.bf_bank_sleep.value) != ALL_BANKS & ~1, "the spare bank slept with cells in the buffer"
    bench.read_oldest()
    await bench.drain()
    bench.check_done()

    # the last cell left in the cycle its read was performed
    last_read = bench.fires[-1][0]
    await bench.wait_sleep(ALL_BANKS & ~1, limit=idle_us * period * 3)
    slept = bench.cycle
    elapsed = slept - last_read
    low = (idle_us - 1) * period
    high = idle_us * period + 4
    dut._log.info("banks slept %d cycles after the buffer emptied", elapsed)
    assert low <= elapsed <= high, f"slept {elapsed} cycles after emptying, expected {low} to {high}"
