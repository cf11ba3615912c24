import cocotb
from cocotb.triggers import ClockCycles

from kpcov import CovEnv, pfc_kinds, release_output
from kpenv import packets, regs, watchdog

QPN = 0x000F71
FILLER_PRIO = 7
PRIO = 3
FLOOR = 10


def tagged(length, psn, prio=PRIO, **options):
    return packets.roce_sized(QPN, length, psn=psn, tags=((packets.TPID_CTAG, prio, 4),), **options)


async def stalled(env, shared_pool, max_frame=9216):
    """Host stalled behind a RoCEv2 filler on the strict priority; queue PRIO has a floor and ALPHA 0."""
    await env.bring_up(qpns=(QPN,), shared_pool=shared_pool, alpha=0,
                       queue_regs={(PRIO, regs.Q_FLOOR): FLOOR, (FILLER_PRIO, regs.Q_FLOOR): 400},
                       port_regs={regs.P_CFG: PRIO << 1, regs.P_MAX_FRAME: max_frame},
                       global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
    await stall(env, max_frame)


async def stall(env, max_frame):
    env.host.pause = True
    env.credit_hold = True
    # two fillers, so the host output never runs out of the strict priority's cells
    for psn in range(2):
        await env.send(tagged(max_frame - 200, 100 + psn, prio=FILLER_PRIO))
    await env.wait_mac()
    await ClockCycles(env.dut.clk, 100)


async def settle(env, record=None):
    await env.wait_mac()
    await ClockCycles(env.dut.clk, 200)
    queue = env.model.queues[env.qid(PRIO)]
    return (queue.floor_used, queue.shared_used)


@cocotb.test()
async def rollback_release_order(dut):
    """A failed frame's charge leaves the shared pool before the floor, which the next frame's admission shows."""
    env = CovEnv(dut, seed=901)

    async def body():
        await stalled(env, shared_pool=6)
        await env.send(tagged(200, 1))
        state = await settle(env)
        # 12 cells, 6 to the floor and 6 to the shared pool, all given back when the ICRC fails
        record = await env.send(tagged(740, 2, bad_icrc=True))
        after = await settle(env)
        if not record.outcome.admitted or state != (4, 0) or after != (4, 0):
            env.error(f"the model's floor and shared use {state} then {after}")
        # admitted only if the release took the shared cells first
        record = await env.send(tagged(740, 3))
        await settle(env)
        if not record.outcome.forwarded:
            env.error("the model drops the frame after the rollback")
        await release_output(env)
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)


@cocotb.test()
async def surplus_release_order(dut):
    """The surplus charge of a frame that is not IP leaves the shared pool before the floor."""
    env = CovEnv(dut, seed=902, port=1)
    env.spread()

    async def body():
        await stalled(env, shared_pool=10, max_frame=1024)

        # in KP4 once more on a second port, with the host stalled again
        for turn in dict.fromkeys(turn % env.num_ports for turn in (1, 3)):
            if turn != env.port:
                await env.move_to(turn)
                await stall(env, max_frame=1024)
            await env.send(tagged(200, 1))
            await settle(env)
            # charged 16 cells, 6 to the floor and 10 shared, and holds 4, so 12 go back
            record = await env.send(packets.raw_l2(200, seed=2))
            state = await settle(env)
            if not record.outcome.forwarded or state != (8, 0):
                env.error(f"port {env.port}: the model's floor and shared use {state} after the surplus")
            record = await env.send(tagged(740, 3))
            await settle(env)
            if not record.outcome.forwarded:
                env.error(f"port {env.port}: the model drops the frame after the surplus release")
            await release_output(env)
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)


@cocotb.test()
async def headroom_released_first(dut):
    """A failed frame charged to headroom gives it back first, so its queue leaves XOFF with shared cells held."""
    env = CovEnv(dut, seed=903, port=2)
    cocotb.start_soon(env.watch_pfc())
    prio = 2
    changes = []
    env.model.pfc_listener = lambda port, queue_prio, state: changes.append((port, queue_prio, state))

    async def body():
        await env.bring_up(qpns=(QPN,), shared_pool=8, alpha=0,
                           queue_regs={(prio, regs.Q_XOFF): 100, (prio, regs.Q_XON): 50,
                                       (FILLER_PRIO, regs.Q_FLOOR): 400},
                           port_regs={regs.P_CFG: (1 << (8 + prio)) | (PRIO << 1), regs.P_HEADROOM: 100},
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        env.host.pause = True
        env.credit_hold = True
        for psn in range(2):
            await env.send(tagged(8000, 100 + psn, prio=FILLER_PRIO))
        await settle(env)

        # 8 shared cells, then 12 headroom cells of a frame that fails its ICRC
        await env.send(tagged(500, 1, prio=prio))
        await settle(env)
        record = await env.send(tagged(740, 2, prio=prio, bad_icrc=True))
        await settle(env)
        queue = env.model.queues[env.qid(prio)]
        if not record.outcome.admitted or changes != [(env.port, prio, True), (env.port, prio, False)] or \
                queue.shared_used != 8:
            env.error(f"the model's XOFF changes {changes}, queue {queue}")
        kinds = pfc_kinds(env.pfc_frames)
        if kinds != ["xoff", "xon"]:
            env.error(f"PFC frames {kinds}: XOFF at the headroom charge and XON at its release expected")

        # the queue takes headroom again for the next frame
        await env.send(tagged(300, 3, prio=prio))
        await settle(env)
        await release_output(env)
        await ClockCycles(dut.clk, 300)
        kinds = pfc_kinds(env.pfc_frames)
        if kinds != ["xoff", "xon", "xoff", "xon"]:
            env.error(f"PFC frames {kinds} after the drain")
        env.count_pfc(kinds)
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 300000)
