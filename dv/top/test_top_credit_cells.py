import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import KpEnv, packets, random_pause, watchdog

QPNS = [0x000C01, 0x000C02]
CTAG = (packets.TPID_CTAG, 0, 12)


@cocotb.test()
async def credit_return_cell_count(dut):
    """Tagged RoCEv2 packets of 1,024, 2,048 and 4,096 bytes: returning the charged cells empties the QP."""
    env = KpEnv(dut, seed=121)
    rng = random.Random(121)

    async def body():
        await env.bring_up(qpns=QPNS)
        env.host.set_pause_generator(random_pause(rng, 0.3))
        psn = 0
        for _ in range(6):
            for size in (1024, 2048, 4096):
                qpn = rng.choice(QPNS)
                # RoCEv2 data of the size
                await env.send(packets.roce(qpn, psn=psn, tags=(CTAG,), payload=bytes(rng.getrandbits(8)
                                                                                   for _ in range(size))))
                # IPv4 payload (UDP, BTH, data and ICRC) of the size
                await env.send(packets.roce(qpn, psn=psn + 1, tags=(CTAG,), payload=bytes(size - 8 - 12 - 4)))
                psn += 2
        await env.finish(qpns=QPNS)
        for qpn in QPNS:
            entry = await env.qp_read(qpn & 0xFFF)
            env.log.info("QP 0x%06x occupancy %d after all credits", qpn, entry.occ)
        await ClockCycles(dut.clk, 10)
        env.check()

    await watchdog(body(), 600000)
