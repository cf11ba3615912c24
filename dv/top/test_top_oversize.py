import random

import cocotb

from kpenv import KpEnv, packets, random_pause, regs, watchdog

QPN = 0x00C401


@cocotb.test()
async def oversize_at_programmed_max_frame(dut):
    """MAX_FRAME below the default cuts frames at the programmed size."""
    env = KpEnv(dut, seed=42)
    rng = random.Random(42)

    async def body():
        await env.bring_up(qpns=[QPN], port_regs={regs.P_MAX_FRAME: 1518})
        env.host.set_pause_generator(random_pause(rng, 0.3))
        for psn in range(60):
            wire = rng.choice([1514, 1518, 1519, 1522, 2000, 5000, rng.randint(64, 3000)])
            await env.send(packets.roce_sized(QPN, wire - 4, psn=psn))
            # an FCS error on a cut frame is left out, the two tables order the checks differently
            await env.send(packets.udp_sized(wire - 4, seed=psn), fcs_error=wire <= 1518 and rng.random() < 0.2)
        await env.finish(qpns=[QPN])

    await watchdog(body(), 600000)


@cocotb.test()
async def oversize_jumbo_frames(dut):
    """Frames longer than the default MAX_FRAME of 9,216 bytes are cut, dropped and leave no cell behind."""
    env = KpEnv(dut, seed=43)
    rng = random.Random(43)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.host.set_pause_generator(random_pause(rng, 0.3))
        for psn in range(8):
            await env.send(packets.roce_sized(QPN, rng.randint(60, 3000), psn=psn))
            await env.send(packets.roce_sized(QPN, 9213 + rng.randint(0, 700), psn=100 + psn))
            await env.send(packets.udp_sized(9213 + rng.randint(0, 700), seed=psn))
        await env.send(packets.raw_l2(9213))
        await env.send(packets.roce_sized(QPN, 500, psn=200))
        await env.finish(qpns=[QPN])

    await watchdog(body(), 600000)
