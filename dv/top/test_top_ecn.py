import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether

from kpenv import KpEnv, packets, regs, watchdog

QPNS = [0x000D01, 0x000D02]
FILLER_PRIO = 7
TICK = 333
INTERVAL_US = 5


def check_ce_rewrite(env, meta, data):
    pkt = Ether(data)
    if IP in pkt:
        if pkt[IP].tos & 3 != 3:
            env.error(f"marked IPv4 packet PSN {meta.psn} without CE")
        seen = pkt[IP].chksum
        del pkt[IP].chksum
        recomputed = Ether(bytes(pkt))[IP].chksum
        if seen != recomputed:
            env.error(f"marked IPv4 packet PSN {meta.psn}: checksum 0x{seen:04x}, scapy 0x{recomputed:04x}")
    elif IPv6 in pkt and pkt[IPv6].tc & 3 != 3:
        env.error(f"marked IPv6 packet PSN {meta.psn} without CE")


@cocotb.test()
async def ecn_marking_and_cnp(dut):
    """ECT traffic with the host stalled, marked against the model's LFSR; CE rewrite, CNP requests and interval."""
    env = KpEnv(dut, seed=131)
    rng = random.Random(131)

    async def body():
        queue_regs = {
            (0, regs.Q_ECN_MIN): 40,
            (0, regs.Q_ECN_MAX): 700,
            (0, regs.Q_ECN_SLOPE): 90,
        }
        global_regs = {
            regs.QP_ECN_MIN: 60,
            regs.QP_ECN_MAX: 500,
            regs.QP_ECN_SLOPE: 120,
            regs.STRICT_MASK: 1 << FILLER_PRIO,
            regs.CNP_INTERVAL: INTERVAL_US,
        }
        await env.bring_up(qpns=QPNS, queue_regs=queue_regs, global_regs=global_regs,
                           port_regs={regs.P_CFG: FILLER_PRIO << 1})
        env.keep_delivered = True
        env.host.pause = True
        env.credit_hold = True

        # strict-priority filler holds the host output stage, so queue 0 is never read while stalled
        for index in range(6):
            await env.send(packets.udp_sized(9000, seed=index))
        await env.wait_mac()
        await ClockCycles(dut.clk, 100)

        psn = 0
        for _ in range(120):
            qpn = rng.choice(QPNS)
            ecn = rng.choice([1, 2, 2, 0, 3])
            ipv = rng.choice([4, 4, 6])
            await env.send(packets.roce_sized(qpn, rng.randint(60, 700), psn=psn, ecn=ecn, ipv=ipv,
                                              dscp=rng.randint(0, 63)))
            psn += 1
            if psn % 7 == 0:
                # other ECT traffic of the queue draws from the same LFSR
                await env.send(packets.udp_sized(rng.randint(60, 500), ecn=2, seed=psn))
        await env.wait_mac()
        marks = env.model.port_stats[0]["ECN_MARK"]
        env.log.info("model: %d marks, %d CNP requests in the stalled burst", marks,
                     len(env.model.cnp_requests))
        if not 10 < marks < 130:
            env.error(f"the burst gives {marks} marks in the model, the probabilities are not between 0 and 1")

        await env.drain()
        for meta, data in env.delivered:
            if meta.mark:
                check_ce_rewrite(env, meta, data)

        # CNP interval: CE frames every 3 microseconds against an interval of 5
        env.credit_hold = False
        await ClockCycles(dut.clk, 20 * TICK)
        start = env.cycle
        for step in range(12):
            while env.cycle < start + 3 * TICK * step:
                await RisingEdge(dut.clk)
            await env.send(packets.roce_sized(QPNS[0], 100, psn=1000 + step, ecn=3))
        env.log.info("CNP requests seen %d, model %d", len(env.cnp_seen), len(env.model.cnp_requests))
        await env.finish(qpns=QPNS)

    await watchdog(body(), 800000)
