import cocotb
from cocotb.triggers import ClockCycles

from kpcov import CovEnv, check_interrupt
from kpenv import packets, regs, watchdog
from kpmodel.model import OCC_MAX

QPN = 0x000F21
JUMBO = 9000


@cocotb.test()
async def qp_occupancy_saturates(dut):
    """Credits held while the host drains: the QP occupancy stops at 32,767, and the returns past it clamp."""
    env = CovEnv(dut, seed=831)
    env.spread()

    async def body():
        await env.bring_up(qpns=(QPN,))
        env.credit_hold = True
        cells = -(-(JUMBO + 4) // 64)
        frames = OCC_MAX // cells + 3
        # sixteen frames from each port in turn
        for psn in range(frames):
            await env.move_to(psn // 16)
            await env.send(packets.roce_sized(QPN, JUMBO, psn=psn))
            if psn % 16 == 15:
                await env.wait_pending(16)
        await env.wait_pending(0)
        await ClockCycles(dut.clk, 100)
        entry = await env.qp_read(QPN & 0xFFF)
        if entry.occ != OCC_MAX or env.model.qps[QPN & 0xFFF].occ != OCC_MAX:
            env.error(f"QP occupancy {entry.occ} after {frames * cells} cells charged, {OCC_MAX} expected")

        # the returns give back more than the saturated occupancy
        env.credit_hold = False
        await env.drain()
        underflows = env.model.global_stats["CR_UNDERFLOW"]
        env.log.info("%d returns clamped at zero", underflows)
        if underflows < 2:
            env.error(f"the model clamps {underflows} returns")
        await check_interrupt(env, regs.INT_CR_UNDERFLOW, "CR_UNDERFLOW")
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 1500000)
