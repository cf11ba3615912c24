import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import KpEnv, packets, regs, watchdog

QPN = 0x000701


async def snapshot(env):
    await ClockCycles(env.dut.clk, 300)
    used = await env.read(regs.BUF_USED)
    charged = await env.read(regs.CHARGED)
    occ = (await env.qp_read(QPN & 0xFFF)).occ
    return used, charged, occ


@cocotb.test()
async def jumbo_icrc_failure_rollback(dut):
    """A jumbo frame that fails its ICRC after its cells are written gives back every cell and charge."""
    env = KpEnv(dut, seed=71)
    rng = random.Random(71)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.host.pause = True
        env.credit_hold = True
        for psn in range(6):
            await env.send(packets.roce_sized(QPN, rng.randint(200, 3000), psn=psn))
        await env.wait_mac()
        before = await snapshot(env)
        if before[2] != env.model.qps[QPN & 0xFFF].occ:
            env.error(f"QP occupancy {before[2]} before the jumbo frame, model {env.model.qps[QPN & 0xFFF].occ}")

        bad_frames = [
            ("icrc", packets.roce_sized(QPN, 9212, psn=50, bad_icrc=True), False),
            ("icrc_tagged_v6", packets.roce_sized(QPN, 9000, psn=51, ipv=6, tags=((packets.TPID_CTAG, 0, 5),),
                                                  bad_icrc=True), False),
            ("fcs", packets.roce_sized(QPN, 9212, psn=52), True),
        ]
        for name, frame, fcs_error in bad_frames:
            await env.send(frame, fcs_error=fcs_error)
            # the cells are in the buffer before the last beat arrives
            await ClockCycles(dut.clk, 100)
            during = await env.read(regs.BUF_USED)
            if during <= before[0]:
                env.error(f"{name}: BUF_USED {during} in the middle of the frame, {before[0]} before it")
            await env.wait_mac()
            after = await snapshot(env)
            env.log.info("%s: BUF_USED, CHARGED, QP occupancy before %s, after %s", name, before, after)
            if after != before:
                env.error(f"{name}: BUF_USED, CHARGED, QP occupancy {after} after the failed frame, {before} before")

        await env.finish(qpns=[QPN])

    await watchdog(body(), 400000)
