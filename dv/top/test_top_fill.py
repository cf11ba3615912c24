import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import KpEnv, packets, random_pause, regs, watchdog

QPN = 0x000B01
FRAME = 9000
CELLS = -(-(FRAME + 4) // 64)
FITTING = 56
# the pool leaves room below one frame, far above what the host output stage can prefetch
POOL = FITTING * CELLS + 20


@cocotb.test()
async def fill_to_full_then_drain(dut):
    """Long packets fill the shared pool while the host is stalled, then a slow host drains it intact."""
    env = KpEnv(dut, seed=111)
    rng = random.Random(111)

    async def body():
        await env.bring_up(qpns=[QPN], shared_pool=POOL, alpha=7)
        env.host.pause = True
        env.credit_hold = True
        records = []
        for psn in range(FITTING + 12):
            records.append(await env.send(packets.roce_sized(QPN, FRAME, psn=psn)))
        await env.wait_mac()
        dropped = sum(not record.outcome.admitted for record in records)
        await ClockCycles(dut.clk, 200)
        if dropped != 12:
            env.error(f"the model drops {dropped} frames, 12 expected from the pool size")

        used = await env.read(regs.BUF_USED)
        status = await env.read(regs.STATUS)
        live = (status >> regs.STATUS_BANK_LIVE_LSB) & 0xFF
        awake = (status >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF
        needed = -(-used // 2048)
        env.log.info("full: BUF_USED %d, BANK_LIVE 0x%02x, BANK_AWAKE 0x%02x", used, live, awake)
        if live & (live + 1) or bin(live).count("1") > needed + 1:
            env.error(f"BANK_LIVE 0x{live:02x} with {used} cells: the cells are not packed into the low banks")
        if live & ~awake:
            env.error(f"BANK_LIVE 0x{live:02x} holds a bank that is not awake (0x{awake:02x})")
        pool_drops = await env.read64(regs.drop_stat(0, "POOL"))
        if pool_drops != 12:
            env.error(f"POOL drops {pool_drops} at full, model 12")

        # slow host
        env.host.set_pause_generator(random_pause(rng, 0.9))
        env.host.pause = False
        env.credit_hold = False
        while env.pending() > FITTING // 2:
            await ClockCycles(dut.clk, 256)
        env.host.set_pause_generator(random_pause(rng, 0.8))
        await env.finish(qpns=[QPN])

    await watchdog(body(), 900000)
