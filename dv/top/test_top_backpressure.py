import random

import cocotb

from kpenv import KpEnv, burst_pause, packets, random_pause, watchdog

QPNS = [0x000201, 0x000202]


@cocotb.test()
async def host_backpressure_random_and_long(dut):
    """Random host tready and stalls of thousands of cycles, without loss."""
    env = KpEnv(dut, seed=31)
    rng = random.Random(31)

    async def body():
        await env.bring_up(qpns=QPNS)
        env.mac.set_pause_generator(random_pause(rng, 0.1))
        env.host.set_pause_generator(random_pause(rng, 0.7))
        for psn in range(150):
            await env.send(packets.roce_sized(rng.choice(QPNS), rng.randint(60, 2000), psn=psn))
            if psn % 4 == 0:
                await env.send(packets.udp_sized(rng.randint(60, 1500), seed=psn))
        await env.wait_mac()
        env.host.set_pause_generator(burst_pause(rng, 40, 3000))
        for psn in range(150, 450):
            await env.send(packets.roce_sized(rng.choice(QPNS), rng.randint(60, 4000), psn=psn))
            if psn % 5 == 0:
                await env.send(packets.udp_sized(rng.randint(60, 1500), seed=psn))
            if env.pending() > 150:
                await env.wait_pending(100)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 2000000)
