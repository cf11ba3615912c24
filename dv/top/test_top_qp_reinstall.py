import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import KpEnv, packets, random_pause, watchdog

QPN = 0x3AB801
OTHER = 0x000802


@cocotb.test()
async def qp_reinstalled_with_old_credits(dut):
    """A QP removed with packets buffered and installed again; its old credits count as stale."""
    env = KpEnv(dut, seed=81)
    rng = random.Random(81)

    async def body():
        await env.bring_up(qpns=[QPN, OTHER])
        env.host.pause = True
        env.credit_hold = True
        for psn in range(10):
            await env.send(packets.roce_sized(QPN, rng.randint(60, 2500), psn=psn))
            await env.send(packets.roce_sized(OTHER, rng.randint(60, 500), psn=psn))
        await env.wait_mac()
        await ClockCycles(dut.clk, 100)

        await env.qp_remove(QPN)
        removed = await env.qp_read(QPN & 0xFFF)
        if removed.valid or removed.gen != 1:
            env.error(f"removed entry reads {removed}")
        # a packet to the removed QP is unknown
        await env.send(packets.roce_sized(QPN, 300, psn=100))
        await env.qp_install(QPN)
        fresh = await env.qp_read(QPN & 0xFFF)
        if fresh.occ != 0 or fresh.gen != 2:
            env.error(f"reinstalled entry reads {fresh}")
        for psn in range(200, 205):
            await env.send(packets.roce_sized(QPN, rng.randint(60, 2500), psn=psn))
        await env.wait_mac()

        # deliver everything and keep the credits
        env.host.set_pause_generator(random_pause(rng, 0.3))
        env.host.pause = False
        while env.pending():
            await ClockCycles(dut.clk, 64)
        await ClockCycles(dut.clk, 100)
        old = [item for item in env.credit_queue if item[0] == QPN and item[1] == 1]
        new = [item for item in env.credit_queue if item not in old]
        env.credit_queue.clear()
        if len(old) != 10:
            env.error(f"{len(old)} packets of the old generation delivered, 10 sent")

        # stale credits leave the new QP untouched
        for qpn, gen, cells in old:
            await env.send_credit(qpn, gen, cells)
        await ClockCycles(dut.clk, 50)
        await env.check_qps([QPN])
        stale = await env.read64(0x2400 + 8 * 2)
        if stale != 10:
            env.error(f"CR_GEN_MISMATCH {stale} after the old credits, 10 expected")
        env.credit_queue.extend(new)
        env.credit_hold = False
        await env.finish(qpns=[QPN, OTHER])

    await watchdog(body(), 400000)
