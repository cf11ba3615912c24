import random

import cocotb
from cocotb.triggers import ClockCycles

from kp4env import PortsEnv
from kpenv import packets, regs, watchdog
from test_top_ecn import check_ce_rewrite

# one QP pair a port, so that the order of admissions between ports does not matter
QPNS = ((0x000D01, 0x000D02), (0x001D03, 0x000D04), (0x000D05, 0x020D06), (0x000D07, 0x000D08))
FILLER_PRIO = 7
OTHER_PRIO = 6
TICK = 333
INTERVAL_US = 5
ECN = {
    # (min, max, slope) of queue 0 and 1 of each port
    0: ((40, 700, 90), (20, 300, 200)),
    1: ((10, 400, 150), (60, 900, 60)),
    2: ((0, 200, 300), (30, 500, 120)),
    3: ((80, 600, 100), (5, 250, 250)),
}


@cocotb.test()
async def kp4_ecn_marks_and_cnp(dut):
    """ECT traffic on four ports with the host stalled, marked against each port's own LFSR; CNP requests."""
    env = PortsEnv(dut, seed=531)
    rng = random.Random(531)

    async def body():
        queue_regs = {}
        for port, settings in ECN.items():
            for prio, (low, high, slope) in enumerate(settings):
                queue_regs[(port, prio, regs.Q_ECN_MIN)] = low
                queue_regs[(port, prio, regs.Q_ECN_MAX)] = high
                queue_regs[(port, prio, regs.Q_ECN_SLOPE)] = slope
        global_regs = {
            regs.QP_ECN_MIN: 60,
            regs.QP_ECN_MAX: 500,
            regs.QP_ECN_SLOPE: 120,
            regs.STRICT_MASK: 1 << FILLER_PRIO,
            # one request a QP in the burst, so that no microsecond boundary can decide one
            regs.CNP_INTERVAL: 4000,
        }
        # the reset PCP map puts pcp 0 and 1 in priorities 0 and 1; other traffic goes to priority 6 or 7
        port_regs = {regs.P_CFG: lambda port: (FILLER_PRIO if port == 0 else OTHER_PRIO) << 1}
        all_qpns = [qpn for pair in QPNS for qpn in pair]
        await env.bring_up(qpns=all_qpns, queue_regs=queue_regs, global_regs=global_regs, port_regs=port_regs)
        env.keep_delivered = True
        env.host.pause = True
        env.credit_hold = True

        # a strict-priority filler holds the host output stage, so no other queue is read while stalled
        env.queue_frame(packets.udp_sized(9000, seed=1), 0)
        await env.wait_idle()
        await ClockCycles(dut.clk, 100)

        psn = 0
        for _ in range(90):
            for port in range(4):
                prio = rng.choice([0, 1])
                qpn = rng.choice(QPNS[port])
                ecn = rng.choice([1, 2, 2, 0, 3])
                tags = ((packets.TPID_CTAG, prio, 5),) if rng.random() < 0.8 or prio else ()
                env.queue_frame(packets.roce_sized(qpn, rng.randint(60, 700), psn=psn, ecn=ecn,
                                                   ipv=rng.choice([4, 4, 6]), tags=tags,
                                                   dscp=rng.randint(0, 63)), port)
                if psn % 9 == 0:
                    # ECT traffic that is not RoCEv2 draws from the port's LFSR too
                    env.queue_frame(packets.udp_sized(rng.randint(60, 500), ecn=2, seed=psn), port)
                psn += 1
        await env.wait_idle()
        for port in range(4):
            marks = env.model.port_stats[port]["ECN_MARK"]
            env.log.info("port %d: %d marks in the model", port, marks)
            if not 3 < marks < 100:
                env.error(f"port {port}: {marks} marks in the model, the probabilities are not between 0 and 1")
        env.log.info("model: %d CNP requests in the stalled burst", len(env.model.cnp_requests))

        await env.drain()
        marked = 0
        for meta, data in env.delivered:
            if meta.mark:
                marked += 1
                check_ce_rewrite(env, meta, data)
        env.log.info("%d marked packets delivered", marked)

        # CNP interval: CE frames every 3 microseconds against an interval of 5, on every port
        await env.write(regs.CNP_INTERVAL, INTERVAL_US)
        env.credit_hold = False
        await ClockCycles(dut.clk, 20 * TICK)
        start = (env.cycle - env.reset_cycle) // TICK + 2
        for step in range(12):
            for port in range(4):
                # starts early in a microsecond, so that each admission falls in the same microsecond
                begin = env.reset_cycle + (start + 3 * step) * TICK + 40 + 8 * port
                env.queue_frame(packets.roce_sized(QPNS[port][0], 100, psn=1000 + step, ecn=3), port,
                                not_before=begin)
        await env.wait_idle()
        env.log.info("CNP requests seen %d, model %d", len(env.cnp_seen), len(env.model.cnp_requests))
        await env.finish_ports(qpns=all_qpns)

    await watchdog(body(), 3000000)
