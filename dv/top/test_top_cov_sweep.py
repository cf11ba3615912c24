import cocotb
from cocotb.triggers import ClockCycles

from kpcov import CovEnv
from kpenv import packets, regs, watchdog

QPNS = tuple(0x020000 | (64 * index + 5) for index in range(64))
SWEEP_CYCLES = 4096 * 64


@cocotb.test()
async def cnp_recent_cleared_by_sweep(dut):
    """CNP_RECENT of entries spread over the QP memory is cleared within one sweep once their interval has passed."""
    env = CovEnv(dut, seed=861)
    env.spread()

    async def body():
        await env.bring_up(qpns=QPNS, global_regs={regs.CNP_INTERVAL: 1})
        # a quarter of the entries from each port
        for psn, qpn in enumerate(QPNS):
            await env.move_to(4 * psn // len(QPNS))
            await env.send(packets.roce_sized(qpn, 200, psn=psn, ecn=3))
        await env.wait_pending(0)
        if len(env.model.cnp_requests) != len(QPNS):
            env.error(f"the model requests {len(env.model.cnp_requests)} CNPs for {len(QPNS)} QPs")
        recent = 0
        for qpn in QPNS[-8:]:
            recent += (await env.qp_read(qpn & 0xFFF)).cnp_recent
        env.log.info("%d of the last 8 entries have CNP_RECENT set after the requests", recent)

        await ClockCycles(dut.clk, SWEEP_CYCLES + 1000)
        for qpn in QPNS:
            entry = await env.qp_read(qpn & 0xFFF)
            if entry.cnp_recent:
                env.error(f"QP 0x{qpn:06x} keeps CNP_RECENT one sweep after its interval")
            env.model.qps[qpn & 0xFFF].cnp_recent = False
        for psn, qpn in enumerate(QPNS):
            await env.move_to(4 * psn // len(QPNS) + 1)
            await env.send(packets.roce_sized(qpn, 200, psn=100 + psn, ecn=3))
        await env.finish(qpns=QPNS)
        if len(env.model.cnp_requests) != 2 * len(QPNS):
            env.error("the model does not request a CNP for every QP again")
        env.check()

    await watchdog(body(), SWEEP_CYCLES + 200000)
