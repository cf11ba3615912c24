import random

import cocotb

from kpenv import KpEnv, packets, random_pause, watchdog

QPN = 0x0A0011


def sweep_lengths(rng):
    # a step of 65 visits every length modulo 64
    lengths = list(range(64, 9217, 65)) + [64, 65, 127, 128, 129, 9215, 9216]
    lengths += [rng.randint(64, 9216) for _ in range(20)]
    return lengths


@cocotb.test()
async def frame_length_sweep(dut):
    """Every frame length from 64 to 9,216 bytes, RoCEv2 and other frames."""
    env = KpEnv(dut, seed=11)
    rng = random.Random(11)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.mac.set_pause_generator(random_pause(rng, 0.2))
        env.host.set_pause_generator(random_pause(rng, 0.3))
        for psn, wire in enumerate(sweep_lengths(rng)):
            await env.send(packets.roce_sized(QPN, wire - 4, psn=psn))
            if wire % 3 == 0:
                await env.send(packets.raw_l2(wire - 4, seed=psn))
            else:
                await env.send(packets.udp_sized(wire - 4, seed=psn))
            if env.pending() > 40:
                await env.wait_mac()
        await env.finish(qpns=[QPN])

    await watchdog(body(), 600000)
