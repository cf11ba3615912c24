import random

import cocotb

from kpenv import KpEnv, packets, random_pause, watchdog

QPN = 0x0A0011

# the sweep is split in two runs at this length, so both simulators can run the halves side by side
SPLIT = 6500


def sweep_lengths(rng):
    # a step of 65 visits every length modulo 64
    lengths = list(range(64, 9217, 65)) + [64, 65, 127, 128, 129, 9215, 9216]
    lengths += [rng.randint(64, 9216) for _ in range(20)]
    return lengths


async def run_sweep(dut, long_half):
    env = KpEnv(dut, seed=11)
    rng = random.Random(11)
    lengths = sweep_lengths(rng)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.mac.set_pause_generator(random_pause(rng, 0.2))
        env.host.set_pause_generator(random_pause(rng, 0.3))
        for psn, wire in enumerate(lengths):
            if (wire > SPLIT) != long_half:
                continue
            await env.send(packets.roce_sized(QPN, wire - 4, psn=psn))
            if wire % 3 == 0:
                await env.send(packets.raw_l2(wire - 4, seed=psn))
            else:
                await env.send(packets.udp_sized(wire - 4, seed=psn))
            if env.pending() > 40:
                await env.wait_mac()
        await env.finish(qpns=[QPN])

    await watchdog(body(), 600000)


@cocotb.test()
async def frame_length_sweep(dut):
    """Every frame length from 64 to 6,500 bytes, RoCEv2 and other frames."""
    await run_sweep(dut, long_half=False)
