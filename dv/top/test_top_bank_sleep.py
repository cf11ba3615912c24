import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import regs, watchdog
from kpmac import wire_record
from kppower import (BANK_CELLS, BANKS, CAP_CELLS, LINE_GBPS, NUM_CELLS, QPNS, FrameMaker, ListSource, PacedSource,
                     PowerEnv, cells_of, check_forwarded)

SLEEP_FLOOR = 5
QUARTER = NUM_CELLS // 4

# the testbench's count leads BUF_USED, so the buffer stays below a quarter
FILL_HIGH = 4000
FILL_LOW = 1200
ROUNDS = 3
BURST_MIX = ((0, 20), (1024, 20), (4096, 60))
BURST_CELLS = 15200


async def low_occupancy(dut, telem=False, carve=0, read_share=0.0, shared_pool=14000):
    """Line-rate traffic with the host stalled and released so the buffer stays below a quarter full, with
    TELEM.EN set on every port when telem is, and with CARVE set to carve and read_share of the frames READ
    responses when carve is."""
    env = PowerEnv(dut, 711)
    maker = FrameMaker(random.Random(711), read_share=read_share)
    sources = [PacedSource(env, port, LINE_GBPS[env.num_ports], maker) for port in range(env.num_ports)]
    headroom = 70 * env.num_ports
    for port, source in enumerate(sources):
        source.allow = lambda: env.buffered_cells() + headroom < FILL_HIGH
        env.driver.set_source(port, source)

    async def body():
        await env.bring_up(telem=telem, carve=carve, shared_pool=shared_pool)
        monitor = env.attach_monitor()
        await env.wait_banks_asleep()
        monitor.watch_sleep(SLEEP_FLOOR)
        for source in sources:
            source.start()

        peak_used = 0
        for round_index in range(ROUNDS):
            # fill with the host stalled
            env.host.pause = True
            start = env.cycle
            while env.buffered_cells() + headroom < FILL_HIGH - 100 and env.cycle - start < 40000:
                await ClockCycles(dut.clk, 32)
            await ClockCycles(dut.clk, 64)
            used = await env.read(regs.BUF_USED)
            awake, live = await env.bank_status()
            peak_used = max(peak_used, used)
            env.log.info("round %d: BUF_USED %d (testbench count %d), BANK_AWAKE 0x%02x, BANK_LIVE 0x%02x, "
                         "%d banks asleep", round_index, used, env.buffered_cells(), awake, live,
                         monitor.asleep())
            if used >= QUARTER:
                env.error(f"round {round_index}: BUF_USED {used} is not below a quarter of the buffer")

            # drain with the traffic still arriving
            env.host.pause = False
            start = env.cycle
            while env.buffered_cells() > FILL_LOW and env.cycle - start < 40000:
                await ClockCycles(dut.clk, 32)

        for source in sources:
            source.stop()
        await env.wait_sources(sources)
        await env.drain()
        monitor.end_sleep_watch("bank sleep below a quarter of the buffer")
        env.log.info("peak BUF_USED %d of %d cells", peak_used, NUM_CELLS)
        if peak_used <= BANK_CELLS:
            env.error(f"peak BUF_USED {peak_used}: the test never needed a second bank")
        if telem:
            env.check_stamped()
        if carve:
            env.check_carved(maker, carve)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 600000)


@cocotb.test()
async def low_occupancy_sleep(dut):
    """Line-rate traffic with the host stalled and released so the buffer stays below a quarter full."""
    await low_occupancy(dut)


@cocotb.test()
async def low_occupancy_sleep_telem(dut):
    """The same traffic with TELEM.EN set on every port, so that every packet carries a trailer."""
    await low_occupancy(dut, telem=True)


@cocotb.test()
async def burst_into_sleeping_banks(dut):
    """From idle with seven banks asleep, a line-rate burst on every port that needs all eight banks."""
    env = PowerEnv(dut, 712)
    maker = FrameMaker(random.Random(712), mix=BURST_MIX)
    sources = [ListSource() for _ in range(env.num_ports)]
    for port, source in enumerate(sources):
        env.driver.set_source(port, source)

    async def body():
        # a shared pool up to the cap, so only the buffer itself could drop
        await env.bring_up(shared_pool=CAP_CELLS, alpha=7, floor=0)
        monitor = env.attach_monitor()
        await env.wait_banks_asleep()
        asleep = monitor.asleep()
        if asleep != BANKS - 1:
            env.error(f"the monitor shows {asleep} banks asleep where BANK_AWAKE shows seven")

        records = []
        cells = 0
        while cells < BURST_CELLS:
            port = len(records) % env.num_ports
            record = wire_record(maker.wire(), port)
            records.append(record)
            sources[port].records.append(record)
            cells += cells_of(record.wire)
        env.log.info("burst of %d frames, %d cells, on %d ports at line rate", len(records), cells, env.num_ports)

        env.host.pause = True
        monitor.wfifo_on = True
        start = env.cycle
        while any(source.pending() for source in sources) or env.driver.busy():
            await ClockCycles(dut.clk, 16)
        burst_cycles = env.cycle - start
        await ClockCycles(dut.clk, 500)
        monitor.wfifo_on = False

        used = await env.read(regs.BUF_USED)
        awake, live = await env.bank_status()
        no_free = await env.read64(regs.global_stat("DROP_NO_FREE_CELL"))
        env.log.info("burst took %d cycles: BUF_USED %d, BANK_AWAKE 0x%02x, BANK_LIVE 0x%02x, "
                     "DROP_NO_FREE_CELL %d, elastic write FIFO peak %d entries", burst_cycles, used, awake, live,
                     no_free, monitor.wfifo_peak)
        if used <= (BANKS - 1) * BANK_CELLS:
            env.error(f"BUF_USED {used} after the burst: it did not need all eight banks")
        if live != 0xFF:
            env.error(f"BANK_LIVE 0x{live:02x} after a burst that needs all eight banks")
        if no_free:
            env.error(f"DROP_NO_FREE_CELL {no_free} after the burst")
        check_forwarded(env, records, "burst")

        env.host.pause = False
        await env.finish(qpns=QPNS)

    await watchdog(body(), 600000)
